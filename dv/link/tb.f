-f rtl/mps_link.f
-f rtl/mps_link_sva.f
dv/link/mps_link_tb_pkg.sv
dv/link/mps_link_channel.sv
dv/link/mps_link_source.sv
dv/link/mps_link_sink.sv
dv/link/mps_link_scoreboard.sv
dv/link/mps_link_cover.sv
dv/link/mps_link_replay_model.sv
dv/formal/link/fv_link_pkg.sv
dv/formal/link/mps_link_e2e_chk.sv
dv/link/tb_link.sv
