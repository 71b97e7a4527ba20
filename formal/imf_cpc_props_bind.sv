// Cascade engine property binds for simulation

`include "imf_cpc_count_bind.sv"
`include "imf_cpc_flush_bind.sv"
`include "imf_cpc_track_bind.sv"
`include "imf_cpc_apb_bind.sv"
