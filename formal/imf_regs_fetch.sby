# Table fetch answers, k-induction of depth 8

[options]
mode prove
depth 8
multiclock off

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top imf_fetch_fv rtl/imf_pkg.sv rtl/imf_ram_sp.sv rtl/imf_regs_tab.sv formal/imf_fetch_props.sv formal/imf_fetch_bind.sv formal/imf_fetch_fv.sv
prep -top imf_fetch_fv

[files]
rtl/imf_pkg.sv ../rtl/imf_pkg.sv
rtl/imf_assert.svh ../rtl/imf_assert.svh
rtl/imf_ram_sp.sv ../rtl/imf_ram_sp.sv
rtl/imf_regs_tab.sv ../rtl/imf_regs_tab.sv
formal/imf_fetch_props.sv imf_fetch_props.sv
formal/imf_fetch_bind.sv imf_fetch_bind.sv
formal/imf_fetch_fv.sv imf_fetch_fv.sv
