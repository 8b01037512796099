// Assertion checkers, bound into the units, simulation only
rtl/sched/mps_rnd_chk.sv
rtl/sched/mps_sel_chk.sv
rtl/xbar/mps_xbar_chk.sv
rtl/egr/mps_egr_chk.sv
rtl/csr/mps_csr_chk.sv
rtl/csr/mps_csr_stats_chk.sv
rtl/common/mps_axis_slice_chk.sv
rtl/ing/mps_ing_chk.sv
rtl/sched/mps_wgt_chk.sv
rtl/sched/mps_fill_chk.sv
rtl/vbm/mps_vbm_chk.sv
rtl/vbm/mps_vbm_list_chk.sv
rtl/vbm/mps_vbm_pfc_chk.sv
rtl/sched/mps_srch_chk.sv
rtl/sched/mps_grd_chk.sv
rtl/top/mps_top_chk.sv
rtl/csr/mps_csr_pfc_chk.sv
rtl/vbm/mps_vbm_mark_chk.sv
