rtl/common/cz_pkg.sv
rtl/sock/cz_sock_pkg.sv
rtl/coh/cz_home_pkg.sv
rtl/common/cz_rr_arb.sv
rtl/ram/fakeram7_256x256.sv
rtl/ram/fakeram_256x64.sv
rtl/ram/fakeregfile_64x64.sv
rtl/ram/fakeregfile_128x64.sv
rtl/common/cz_ram_sp.sv
rtl/common/cz_ram_1r1w.sv
rtl/coh/cz_dir_ecc_enc.sv
rtl/coh/cz_dir_ecc_chk.sv
rtl/coh/cz_dir_ecc_fix.sv
rtl/coh/cz_dir_match.sv
rtl/coh/cz_dir_victim.sv
rtl/coh/cz_dir.sv
rtl/coh/cz_home_lbuf.sv
rtl/coh/cz_home_trk.sv
rtl/coh/cz_home_seq.sv
rtl/coh/cz_home_tx.sv
rtl/coh/cz_home_action.sv
rtl/coh/cz_home_proxy_action.sv
rtl/coh/cz_home_proxy_link.sv
rtl/coh/cz_home_proxy_giveup.sv
rtl/coh/cz_home_proxy_ctl.sv
rtl/coh/cz_home_resp.sv
rtl/coh/cz_home_pipe.sv
rtl/coh/cz_amo.sv
rtl/coh/cz_home_amo.sv
rtl/coh/cz_home.sv
rtl/sock/cz_sock_home.sv
dv/sock_home/tb_sock_home_env.sv
dv/sock_home/tb_sock_home.sv
dv/sock_home/tb_sock_home_small.sv
dv/sock_home/tb_sock_home_many.sv
dv/sock_home/tb_sock_home_big.sv
