+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_cpc_pkg.sv
${IMF_ROOT}/rtl/imf_cpc_ctrl.sv
${IMF_ROOT}/dv/unit/cpc_ctrl/imf_cpc_ctrl_tb.sv
