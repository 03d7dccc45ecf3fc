rtl/pkg/dy_pkg.sv
rtl/rdo/dy_rdo_pkg.sv
rtl/pruner/dy_prune_pkg.sv
rtl/packer/dy_pack_pkg.sv
rtl/common/dy_ram_pkg.sv
rtl/common/dy_fifo.sv
rtl/common/dy_ram_1r1w.sv
rtl/common/dy_ram_row_mux.sv
rtl/common/dy_ram_sp.sv
rtl/common/dy_rst_sync.sv
rtl/fetch/dy_fetch.sv
rtl/fetch/dy_fetch_ar.sv
rtl/fetch/dy_fetch_r.sv
rtl/fetch/dy_orig_store.sv
rtl/pruner/dy_prune_cand.sv
rtl/pruner/dy_prune_grad.sv
rtl/pruner/dy_prune_hist.sv
rtl/pruner/dy_pruner.sv
rtl/neighbor/dy_nbr_cand.sv
rtl/neighbor/dy_nbr_filter.sv
rtl/neighbor/dy_nbr_gather.sv
rtl/neighbor/dy_nbr_line.sv
rtl/neighbor/dy_nbr_pick.sv
rtl/neighbor/dy_nbr_refs.sv
rtl/neighbor/dy_nbr_slot.sv
rtl/neighbor/dy_nbr_subst.sv
rtl/neighbor/dy_nbr_tile.sv
rtl/neighbor/dy_neighbor.sv
rtl/packer/dy_pack_out.sv
rtl/packer/dy_pack_rec.sv
rtl/packer/dy_pack_syn.sv
rtl/packer/dy_packer.sv
rtl/pred/dy_pred.sv
rtl/pred/dy_pred_ctx.sv
rtl/pred/dy_pred_array.sv
rtl/pred/dy_pred_issue.sv
rtl/pred/dy_pred_lane.sv
rtl/pred/dy_pred_short.sv
rtl/pred/dy_satd.sv
rtl/quadtree/dy_qt_arb.sv
rtl/quadtree/dy_qt_chroma.sv
rtl/quadtree/dy_qt_link.sv
rtl/quadtree/dy_qt_pu.sv
rtl/quadtree/dy_qt_region.sv
rtl/quadtree/dy_qt_store.sv
rtl/quadtree/dy_qt_tile.sv
rtl/quadtree/dy_qt_walk.sv
rtl/quadtree/dy_quadtree.sv
rtl/rdo/dy_rdo.sv
rtl/rdo/dy_rdo_col.sv
rtl/rdo/dy_rdo_dct_fwd.sv
rtl/rdo/dy_rdo_dct_inv.sv
rtl/rdo/dy_rdo_dct_mcm.sv
rtl/rdo/dy_rdo_dct_sum.sv
rtl/rdo/dy_rdo_fast.sv
rtl/rdo/dy_rdo_fast_rate.sv
rtl/rdo/dy_rdo_fast_xform.sv
rtl/rdo/dy_rdo_gather.sv
rtl/rdo/dy_rdo_lane.sv
rtl/rdo/dy_rdo_load.sv
rtl/rdo/dy_rdo_out.sv
rtl/rdo/dy_rdo_quant.sv
rtl/rdo/dy_rdo_rate.sv
rtl/rdo/dy_rdo_seq.sv
rtl/rdo/dy_rdo_xform.sv
rtl/regs/dy_regs.sv
rtl/regs/dy_tile_geom.sv
rtl/sched/dy_sched.sv
rtl/top/dy_imd_top.sv
rtl/top/dy_imd_10b.sv
