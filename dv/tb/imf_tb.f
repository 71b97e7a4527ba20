+incdir+${IMF_ROOT}/rtl
+incdir+${IMF_ROOT}/dv/tb
+incdir+${IMF_ROOT}/dv/tests
${IMF_ROOT}/dv/model/imf_mon_model_pkg.sv
${IMF_ROOT}/dv/model/imf_cal_model_pkg.sv
${IMF_ROOT}/dv/model/imf_model_pkg.sv
${IMF_ROOT}/dv/plant/imf_pll_model.sv
${IMF_ROOT}/dv/plant/imf_beat_model.sv
${IMF_ROOT}/dv/tb/imf_tb.sv
