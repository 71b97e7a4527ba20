# Cascade matrix flush against solve reads, full size, k-induction of depth 4

[options]
mode prove
depth 4
multiclock off

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top imf_cpc_corr_fv rtl/imf_cpc_pkg.sv rtl/imf_ram_sp.sv rtl/imf_cpc_corr.sv formal/imf_cpc_flush_props.sv formal/imf_cpc_flush_bind.sv formal/imf_cpc_corr_fv.sv
prep -top imf_cpc_corr_fv

[files]
rtl/imf_cpc_pkg.sv ../rtl/imf_cpc_pkg.sv
rtl/imf_assert.svh ../rtl/imf_assert.svh
rtl/imf_ram_sp.sv ../rtl/imf_ram_sp.sv
rtl/imf_cpc_corr.sv ../rtl/imf_cpc_corr.sv
formal/imf_cpc_flush_props.sv imf_cpc_flush_props.sv
formal/imf_cpc_flush_bind.sv imf_cpc_flush_bind.sv
formal/imf_cpc_corr_fv.sv imf_cpc_corr_fv.sv
