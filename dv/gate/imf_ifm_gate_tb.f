+incdir+${IMF_ROOT}/dv/ifm
${IMF_ROOT}/dv/ifm/imf_ifm_model_pkg.sv
${IMF_ROOT}/dv/ifm/imf_ifm_scene_pkg.sv
${IMF_ROOT}/dv/ifm/imf_ifm_tb.sv
