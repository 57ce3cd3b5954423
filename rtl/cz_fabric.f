// Carrizozo-DIR, default build: every feature
rtl/common/cz_pkg.sv
rtl/sock/cz_sock_pkg.sv
rtl/net/cz_rtr_pkg.sv
rtl/net/cz_ni_pkg.sv
rtl/coh/cz_agent_pkg.sv
rtl/coh/cz_mem_pkg.sv
rtl/coh/cz_home_pkg.sv
rtl/sock/cz_sock_agent_pkg.sv
rtl/top/cz_csr_pkg.sv
rtl/common/cz_rr_arb.sv
rtl/common/cz_fifo.sv
rtl/ram/fakeram7_256x256.sv
rtl/ram/fakeram_256x64.sv
rtl/ram/fakeregfile_64x64.sv
rtl/ram/fakeregfile_128x64.sv
rtl/common/cz_ram_sp.sv
rtl/common/cz_ram_1r1w.sv
rtl/net/cz_route.sv
rtl/net/cz_rtr_input.sv
rtl/net/cz_rtr_valloc.sv
rtl/net/cz_rtr_salloc.sv
rtl/net/cz_rtr_output.sv
rtl/net/cz_rtr.sv
rtl/net/cz_ni_stage.sv
rtl/net/cz_ni_src.sv
rtl/net/cz_ni_tx.sv
rtl/net/cz_ni_rx.sv
rtl/net/cz_ni.sv
rtl/net/cz_reach.sv
rtl/coh/cz_agent_rx.sv
rtl/coh/cz_agent_tx.sv
rtl/coh/cz_agent_mshr.sv
rtl/coh/cz_agent_wb.sv
rtl/coh/cz_agent_probe.sv
rtl/coh/cz_agent_fill.sv
rtl/coh/cz_agent.sv
rtl/coh/cz_amo.sv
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
rtl/coh/cz_home_amo.sv
rtl/coh/cz_home.sv
rtl/coh/cz_mem_rd.sv
rtl/coh/cz_mem_wr.sv
rtl/coh/cz_mem.sv
rtl/io/cz_iop_pkg.sv
rtl/io/cz_iop_split.sv
rtl/io/cz_iop_rd.sv
rtl/io/cz_iop_wr.sv
rtl/io/cz_iop_tx.sv
rtl/io/cz_iop.sv
rtl/top/cz_axi_decerr.sv
rtl/top/cz_csr.sv
rtl/top/cz_cfg_rx.sv
rtl/sock/cz_sock_link_credit.sv
rtl/sock/cz_sock_link_ret.sv
rtl/sock/cz_sock_link_rsp_buf.sv
rtl/sock/cz_sock_link_ctrl.sv
rtl/sock/cz_sock_link_tx.sv
rtl/sock/cz_sock_link_rx.sv
rtl/sock/cz_sock_link.sv
rtl/sock/cz_sock_rr.sv
rtl/sock/cz_sock_agent_trk.sv
rtl/sock/cz_sock_agent_tx.sv
rtl/sock/cz_sock_snoop.sv
rtl/sock/cz_sock_agent.sv
rtl/sock/cz_sock_home.sv
rtl/sock/cz_sock.sv
rtl/top/cz_tile.sv
rtl/top/cz_fabric.sv
