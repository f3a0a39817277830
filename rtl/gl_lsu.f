-f rtl/builds/gl_lsu_vp1_vpf1_mdp1.f
