+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_ifm_pkg.sv
${IMF_ROOT}/rtl/imf_ifm_mask.sv
${IMF_ROOT}/dv/unit/ifm_mask/imf_ifm_mask_tb.sv
