// random_init_module: imf_ifm_top
-f ${IMF_ROOT}/rtl/imf.f
-f ${IMF_ROOT}/rtl/imf_ifm.f
+incdir+${IMF_ROOT}/dv/ifm
${IMF_ROOT}/dv/ifm/imf_ifm_model_pkg.sv
${IMF_ROOT}/dv/ifm/imf_ifm_scene_pkg.sv
${IMF_ROOT}/dv/ifm_joint/imf_ifm_joint_tb.sv
