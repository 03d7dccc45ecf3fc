+incdir+dv/model
+incdir+dv/tb
dv/model/dy_model_pkg.sv
dv/tb/dy_tb_ctrl_if.sv
dv/tb/dy_tb_apb_if.sv
dv/tb/dy_tb_axi_if.sv
dv/tb/dy_tb_axis_if.sv
dv/tb/dy_tb_axis_src_if.sv
dv/tb/dy_tb_pkg.sv
dv/tb/dy_tb_qt_mon.sv
dv/tb/dy_tb_top.sv
dv/tb/dy_tb_formal_bind.sv
