+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_cpc_pkg.sv
${IMF_ROOT}/rtl/imf_sync_reset.sv
${IMF_ROOT}/rtl/imf_cpc_track.sv
${IMF_ROOT}/dv/unit/cpc_track/imf_cpc_track_tb.sv
