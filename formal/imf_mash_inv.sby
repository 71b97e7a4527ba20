# Modulator invariant and carries, k-induction of depth 8

[options]
mode prove
depth 8
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top imf_mash_fv rtl/imf_pkg.sv rtl/imf_ram_sp.sv rtl/imf_regs_tab.sv rtl/imf_regs_ctrl.sv rtl/imf_regs.sv rtl/imf_pd.sv rtl/imf_mash.sv formal/imf_mash_props.sv formal/imf_mash_bind.sv formal/imf_mash_fv.sv
prep -top imf_mash_fv

[files]
rtl/imf_pkg.sv ../rtl/imf_pkg.sv
rtl/imf_assert.svh ../rtl/imf_assert.svh
rtl/imf_ram_sp.sv ../rtl/imf_ram_sp.sv
rtl/imf_regs_tab.sv ../rtl/imf_regs_tab.sv
rtl/imf_regs_ctrl.sv ../rtl/imf_regs_ctrl.sv
rtl/imf_regs.sv ../rtl/imf_regs.sv
rtl/imf_pd.sv ../rtl/imf_pd.sv
rtl/imf_mash.sv ../rtl/imf_mash.sv
formal/imf_mash_props.sv imf_mash_props.sv
formal/imf_mash_bind.sv imf_mash_bind.sv
formal/imf_mash_fv.sv imf_mash_fv.sv
