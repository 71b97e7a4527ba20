+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_pkg.sv
${IMF_ROOT}/rtl/imf_sync.sv
${IMF_ROOT}/rtl/imf_ram_sp.sv
${IMF_ROOT}/rtl/imf_regs_tab.sv
${IMF_ROOT}/rtl/imf_regs_ctrl.sv
${IMF_ROOT}/rtl/imf_regs.sv
${IMF_ROOT}/rtl/imf_seq_prep.sv
${IMF_ROOT}/rtl/imf_seq.sv
${IMF_ROOT}/rtl/imf_ramp.sv
${IMF_ROOT}/rtl/imf_pd.sv
${IMF_ROOT}/rtl/imf_mash.sv
${IMF_ROOT}/rtl/imf_evt.sv
${IMF_ROOT}/rtl/imf_cordic.sv
${IMF_ROOT}/rtl/imf_mon.sv
${IMF_ROOT}/rtl/imf_cal_div.sv
${IMF_ROOT}/rtl/imf_cal_sqrt.sv
${IMF_ROOT}/rtl/imf_cal_err.sv
${IMF_ROOT}/rtl/imf_cal_acc.sv
${IMF_ROOT}/rtl/imf_cal_upd.sv
${IMF_ROOT}/rtl/imf_cal.sv
${IMF_ROOT}/rtl/imf_top.sv
