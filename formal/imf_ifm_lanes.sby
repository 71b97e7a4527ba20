# Interference lane schedule, 4 slots, queue of 2, set period 8, k-induction of depth 10

[options]
mode prove
depth 10
multiclock off

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top imf_ifm_ctrl_fv -G Period=8 rtl/imf_ifm_pkg.sv rtl/imf_ifm_ctrl.sv formal/imf_ifm_lanes_props.sv formal/imf_ifm_lanes_bind.sv formal/imf_ifm_ctrl_fv.sv
prep -top imf_ifm_ctrl_fv

[files]
rtl/imf_ifm_pkg.sv ../rtl/imf_ifm_pkg.sv
rtl/imf_assert.svh ../rtl/imf_assert.svh
rtl/imf_ifm_ctrl.sv ../rtl/imf_ifm_ctrl.sv
formal/imf_ifm_lanes_props.sv imf_ifm_lanes_props.sv
formal/imf_ifm_lanes_bind.sv imf_ifm_lanes_bind.sv
formal/imf_ifm_ctrl_fv.sv imf_ifm_ctrl_fv.sv
