+incdir+${IMF_ROOT}/dv/cpc
${IMF_ROOT}/dv/model/imf_mon_model_pkg.sv
${IMF_ROOT}/dv/cpc/imf_cpc_model_pkg.sv
${IMF_ROOT}/dv/cpc/imf_cpc_scene_pkg.sv
${IMF_ROOT}/dv/cpc/imf_cpc_tb.sv
