# Interference take order and delay line, 4 slots, queue of 2, set period 4, k-induction of depth 10

[options]
mode prove
depth 10
multiclock off

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top imf_ifm_ctrl_fv rtl/imf_ifm_pkg.sv rtl/imf_ifm_ctrl.sv formal/imf_ifm_order_props.sv formal/imf_ifm_order_bind.sv formal/imf_ifm_ctrl_fv.sv
prep -top imf_ifm_ctrl_fv

[files]
rtl/imf_ifm_pkg.sv ../rtl/imf_ifm_pkg.sv
rtl/imf_assert.svh ../rtl/imf_assert.svh
rtl/imf_ifm_ctrl.sv ../rtl/imf_ifm_ctrl.sv
formal/imf_ifm_order_props.sv imf_ifm_order_props.sv
formal/imf_ifm_order_bind.sv imf_ifm_order_bind.sv
formal/imf_ifm_ctrl_fv.sv imf_ifm_ctrl_fv.sv
