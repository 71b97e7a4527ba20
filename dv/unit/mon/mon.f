+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_pkg.sv
${IMF_ROOT}/rtl/imf_cordic.sv
${IMF_ROOT}/rtl/imf_mon.sv
${IMF_ROOT}/dv/unit/mon/imf_cordic_check.sv
${IMF_ROOT}/dv/unit/mon/imf_mon_tb.sv
