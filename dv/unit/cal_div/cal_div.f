+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_pkg.sv
${IMF_ROOT}/rtl/imf_cal_div.sv
${IMF_ROOT}/dv/unit/cal_div/imf_cal_div_tb.sv
