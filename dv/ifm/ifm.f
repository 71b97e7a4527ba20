// random_init_module: imf_ifm_top
-f ${IMF_ROOT}/rtl/imf_ifm.f
-f ${IMF_ROOT}/formal/ifm_props.f
+incdir+${IMF_ROOT}/dv/ifm
${IMF_ROOT}/dv/ifm/imf_ifm_model_pkg.sv
${IMF_ROOT}/dv/ifm/imf_ifm_scene_pkg.sv
${IMF_ROOT}/dv/ifm/imf_ifm_tb.sv
