+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_ifm_pkg.sv
${IMF_ROOT}/rtl/imf_ifm_ctrl.sv
${IMF_ROOT}/dv/unit/ifm_ctrl/imf_ifm_ctrl_tb.sv
