+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_ifm_pkg.sv
${IMF_ROOT}/rtl/imf_ifm_detect.sv
${IMF_ROOT}/dv/unit/ifm_detect/imf_ifm_detect_tb.sv
