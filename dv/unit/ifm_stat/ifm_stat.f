+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_ifm_pkg.sv
${IMF_ROOT}/rtl/imf_ifm_stat.sv
${IMF_ROOT}/dv/unit/ifm_stat/imf_ifm_stat_tb.sv
