+define+GL_VP_EN=1
+define+GL_VPF_EN=1
+define+GL_MDP_EN=0
-f rtl/gl_lsu_common.f
