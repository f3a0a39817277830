rtl/common/gl_pkg.sv
rtl/agu/gl_agu_pkg.sv
rtl/dc/gl_dc_pkg.sv
rtl/ldq/gl_ldq_pkg.sv
rtl/mshr/gl_mshr_pkg.sv
rtl/sbuf/gl_sbuf_pkg.sv
rtl/stq/gl_stq_pkg.sv
rtl/mdp/gl_mdp_pkg.sv
rtl/vp/gl_at_pkg.sv
rtl/vp/gl_vt_pkg.sv
rtl/common/gl_fifo.sv
rtl/common/gl_ram_1p.sv
rtl/common/gl_ram_1r1w.sv
rtl/common/gl_ram_1r1w_mask.sv
rtl/common/gl_rr_arb.sv
rtl/agu/gl_agu.sv
rtl/agu/gl_agu_check.sv
rtl/agu/gl_agu_dtlb.sv
rtl/agu/gl_agu_pma.sv
rtl/agu/gl_agu_walk.sv
rtl/ldq/gl_ldq.sv
rtl/ldq/gl_ldq_ls3.sv
rtl/ldq/gl_ldq_ls4.sv
rtl/ldq/gl_ldq_order.sv
rtl/ldq/gl_ldq_replay.sv
rtl/stq/gl_stq.sv
rtl/stq/gl_stq_fwd.sv
rtl/sbuf/gl_sbuf_pick.sv
rtl/sbuf/gl_sbuf_hold.sv
rtl/sbuf/gl_sbuf_amo.sv
rtl/sbuf/gl_sbuf.sv
rtl/sbuf/gl_sbuf_drain.sv
rtl/sbuf/gl_sbuf_fwd.sv
rtl/dc/gl_dc_arb.sv
rtl/dc/gl_dc_data.sv
rtl/dc/gl_dc_tags.sv
rtl/dc/gl_dc_state.sv
rtl/dc/gl_dc_load.sv
rtl/dc/gl_dc_snoop.sv
rtl/dc/gl_dc.sv
rtl/mshr/gl_mshr_alloc.sv
rtl/mshr/gl_mshr_wbb.sv
rtl/mshr/gl_mshr_snoop.sv
rtl/mshr/gl_mshr_rsp.sv
rtl/mshr/gl_mshr.sv
rtl/l2if/gl_l2if.sv
rtl/mdp/gl_mdp.sv
rtl/vp/gl_at_count.sv
rtl/vp/gl_at_update.sv
rtl/vp/gl_at.sv
rtl/vp/gl_vt.sv
rtl/vp/gl_vpf.sv
rtl/top/gl_regs.sv
rtl/top/gl_lsu.sv
