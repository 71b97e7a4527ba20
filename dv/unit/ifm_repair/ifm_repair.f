+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_ifm_pkg.sv
${IMF_ROOT}/rtl/imf_ifm_repair.sv
${IMF_ROOT}/dv/unit/ifm_repair/imf_ifm_repair_tb.sv
