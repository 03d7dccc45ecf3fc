rtl/pkg/dy_pkg.sv
rtl/common/dy_ram_sp.sv
rtl/common/dy_ram_1r1w.sv
rtl/common/dy_fifo.sv
rtl/common/dy_rst_sync.sv
rtl/regs/dy_regs.sv
rtl/fetch/dy_fetch.sv
rtl/neighbor/dy_neighbor.sv
rtl/pred/dy_pred.sv
rtl/rdo/dy_rdo.sv
rtl/quadtree/dy_quadtree.sv
rtl/packer/dy_packer.sv
rtl/top/dy_imd_top.sv
rtl/top/dy_imd_8b.sv
