dv/bfm/mps_bfm_pkg.sv
dv/bfm/mps_axis_driver.sv
dv/bfm/mps_axis_monitor.sv
dv/bfm/mps_axis_ready_gen.sv
dv/bfm/mps_apb_master.sv
dv/bfm/mps_pfc_pause_driver.sv
dv/top/mps_top_scoreboard.sv
dv/top/mps_top_cover.sv
dv/top/mps_top_pfc_checker.sv
dv/top/mps_top_mark_ref.sv
dv/top/tb_top.sv
