+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_pkg.sv
${IMF_ROOT}/rtl/imf_cpc_pkg.sv
${IMF_ROOT}/rtl/imf_ram_sp.sv
${IMF_ROOT}/rtl/imf_cordic.sv
${IMF_ROOT}/rtl/imf_cpc_norm.sv
${IMF_ROOT}/rtl/imf_cpc_mean.sv
${IMF_ROOT}/rtl/imf_cpc_list.sv
${IMF_ROOT}/rtl/imf_cpc_solve.sv
${IMF_ROOT}/dv/model/imf_mon_model_pkg.sv
${IMF_ROOT}/dv/unit/cpc_solve/imf_cpc_solve_tb.sv
