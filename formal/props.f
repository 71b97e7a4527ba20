+incdir+${IMF_ROOT}/formal
${IMF_ROOT}/formal/imf_apb_props.sv
${IMF_ROOT}/formal/imf_pd_props.sv
${IMF_ROOT}/formal/imf_mash_props.sv
${IMF_ROOT}/formal/imf_fetch_props.sv
${IMF_ROOT}/formal/imf_swap_props.sv
${IMF_ROOT}/formal/imf_commit_props.sv
${IMF_ROOT}/formal/imf_cal_props.sv
${IMF_ROOT}/formal/imf_props_bind.sv
