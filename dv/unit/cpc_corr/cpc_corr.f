+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_cpc_pkg.sv
${IMF_ROOT}/rtl/imf_ram_sp.sv
${IMF_ROOT}/rtl/imf_cpc_corr.sv
${IMF_ROOT}/dv/unit/cpc_corr/imf_cpc_corr_tb.sv
