+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_pkg.sv
${IMF_ROOT}/rtl/imf_ram_sp.sv
${IMF_ROOT}/rtl/imf_cal_err.sv
${IMF_ROOT}/rtl/imf_cal_acc.sv
${IMF_ROOT}/rtl/imf_cal_div.sv
${IMF_ROOT}/rtl/imf_cal_sqrt.sv
${IMF_ROOT}/rtl/imf_cal_upd.sv
${IMF_ROOT}/rtl/imf_cal.sv
${IMF_ROOT}/dv/model/imf_cal_model_pkg.sv
${IMF_ROOT}/dv/unit/cal/imf_cal_tb.sv
