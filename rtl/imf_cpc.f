+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_pkg.sv
${IMF_ROOT}/rtl/imf_cpc_pkg.sv
${IMF_ROOT}/rtl/imf_ram_sp.sv
${IMF_ROOT}/rtl/imf_cordic.sv
${IMF_ROOT}/rtl/imf_sync_reset.sv
${IMF_ROOT}/rtl/imf_cpc_norm.sv
${IMF_ROOT}/rtl/imf_cpc_mean.sv
${IMF_ROOT}/rtl/imf_cpc_list.sv
${IMF_ROOT}/rtl/imf_cpc_regs.sv
${IMF_ROOT}/rtl/imf_cpc_ctrl.sv
${IMF_ROOT}/rtl/imf_cpc_corr.sv
${IMF_ROOT}/rtl/imf_cpc_solve.sv
${IMF_ROOT}/rtl/imf_cpc_track.sv
${IMF_ROOT}/rtl/imf_cpc_top.sv
