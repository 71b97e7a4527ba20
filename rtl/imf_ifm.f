+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_ifm_pkg.sv
${IMF_ROOT}/rtl/imf_ram_sp.sv
${IMF_ROOT}/rtl/imf_ifm_regs.sv
${IMF_ROOT}/rtl/imf_ifm_ctrl.sv
${IMF_ROOT}/rtl/imf_ifm_detect.sv
${IMF_ROOT}/rtl/imf_ifm_mask.sv
${IMF_ROOT}/rtl/imf_ifm_stat.sv
${IMF_ROOT}/rtl/imf_ifm_repair.sv
${IMF_ROOT}/rtl/imf_ifm_top.sv
