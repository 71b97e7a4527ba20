# Cascade register file APB slave and setting ranges, full size, k-induction of depth 6

[options]
mode prove
depth 6
multiclock off

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top imf_cpc_regs_fv rtl/imf_cpc_pkg.sv rtl/imf_cpc_regs.sv formal/imf_cpc_apb_props.sv formal/imf_cpc_apb_bind.sv formal/imf_cpc_regs_fv.sv
prep -top imf_cpc_regs_fv

[files]
rtl/imf_cpc_pkg.sv ../rtl/imf_cpc_pkg.sv
rtl/imf_assert.svh ../rtl/imf_assert.svh
rtl/imf_cpc_regs.sv ../rtl/imf_cpc_regs.sv
formal/imf_cpc_apb_props.sv imf_cpc_apb_props.sv
formal/imf_cpc_apb_bind.sv imf_cpc_apb_bind.sv
formal/imf_cpc_regs_fv.sv imf_cpc_regs_fv.sv
