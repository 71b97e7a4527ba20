# Interference register file APB slave, k-induction of depth 4

[options]
mode prove
depth 4
multiclock off

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top imf_ifm_regs_fv rtl/imf_ifm_pkg.sv rtl/imf_ifm_regs.sv formal/imf_ifm_apb_props.sv formal/imf_ifm_apb_bind.sv formal/imf_ifm_regs_fv.sv
prep -top imf_ifm_regs_fv

[files]
rtl/imf_ifm_pkg.sv ../rtl/imf_ifm_pkg.sv
rtl/imf_assert.svh ../rtl/imf_assert.svh
rtl/imf_ifm_regs.sv ../rtl/imf_ifm_regs.sv
formal/imf_ifm_apb_props.sv imf_ifm_apb_props.sv
formal/imf_ifm_apb_bind.sv imf_ifm_apb_bind.sv
formal/imf_ifm_regs_fv.sv imf_ifm_regs_fv.sv
