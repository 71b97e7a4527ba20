# Bank swaps applied exactly once, k-induction of depth 12

[options]
mode prove
depth 12
multiclock off

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top imf_pd_fv rtl/imf_pkg.sv rtl/imf_ram_sp.sv rtl/imf_pd.sv formal/imf_swap_props.sv formal/imf_swap_bind.sv formal/imf_pd_fv.sv
prep -top imf_pd_fv

[files]
rtl/imf_pkg.sv ../rtl/imf_pkg.sv
rtl/imf_assert.svh ../rtl/imf_assert.svh
rtl/imf_ram_sp.sv ../rtl/imf_ram_sp.sv
rtl/imf_pd.sv ../rtl/imf_pd.sv
formal/imf_swap_props.sv imf_swap_props.sv
formal/imf_swap_bind.sv imf_swap_bind.sv
formal/imf_pd_fv.sv imf_pd_fv.sv
