+incdir+${IMF_ROOT}/rtl
+incdir+${IMF_ROOT}/dv/unit/mash
${IMF_ROOT}/rtl/imf_pkg.sv
${IMF_ROOT}/rtl/imf_mash.sv
${IMF_ROOT}/dv/unit/mash/imf_mash_tb.sv
