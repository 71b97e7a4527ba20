// Interference block property binds for simulation

`include "imf_ifm_order_bind.sv"
`include "imf_ifm_lanes_bind.sv"
`include "imf_ifm_apb_bind.sv"
