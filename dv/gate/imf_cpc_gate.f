+incdir+${IMF_ROOT}/rtl
+incdir+${IMF_ROOT}/dv/gate
${IMF_ROOT}/rtl/imf_pkg.sv
${IMF_ROOT}/rtl/imf_cpc_pkg.sv
${IMF_ROOT}/dv/gate/imf_gate_ram.sv
${IMF_ROOT}/dv/gate/asap7_macros.sv
