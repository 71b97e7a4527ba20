+incdir+${IMF_ROOT}/formal
${IMF_ROOT}/formal/imf_ifm_order_props.sv
${IMF_ROOT}/formal/imf_ifm_lanes_props.sv
${IMF_ROOT}/formal/imf_ifm_apb_props.sv
${IMF_ROOT}/formal/imf_ifm_props_bind.sv
