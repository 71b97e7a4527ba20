# Cascade window counts and closing window, full size, k-induction of depth 4

[options]
mode prove
depth 4
multiclock off

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top imf_cpc_ctrl_fv rtl/imf_cpc_pkg.sv rtl/imf_cpc_ctrl.sv formal/imf_cpc_count_props.sv formal/imf_cpc_count_bind.sv formal/imf_cpc_ctrl_fv.sv
prep -top imf_cpc_ctrl_fv

[files]
rtl/imf_cpc_pkg.sv ../rtl/imf_cpc_pkg.sv
rtl/imf_assert.svh ../rtl/imf_assert.svh
rtl/imf_cpc_ctrl.sv ../rtl/imf_cpc_ctrl.sv
formal/imf_cpc_count_props.sv imf_cpc_count_props.sv
formal/imf_cpc_count_bind.sv imf_cpc_count_bind.sv
formal/imf_cpc_ctrl_fv.sv imf_cpc_ctrl_fv.sv
