+incdir+${IMF_ROOT}/formal
${IMF_ROOT}/formal/imf_cpc_count_props.sv
${IMF_ROOT}/formal/imf_cpc_flush_props.sv
${IMF_ROOT}/formal/imf_cpc_track_props.sv
${IMF_ROOT}/formal/imf_cpc_apb_props.sv
${IMF_ROOT}/formal/imf_cpc_props_bind.sv
