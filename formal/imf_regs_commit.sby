# Commit atomicity of profiles, frame settings and tables, k-induction of depth 3

[options]
mode prove
depth 3
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top imf_commit_fv rtl/imf_pkg.sv rtl/imf_ram_sp.sv rtl/imf_regs_tab.sv rtl/imf_regs_ctrl.sv rtl/imf_regs.sv formal/imf_commit_props.sv formal/imf_commit_bind.sv formal/imf_commit_fv.sv
prep -top imf_commit_fv

[files]
rtl/imf_pkg.sv ../rtl/imf_pkg.sv
rtl/imf_assert.svh ../rtl/imf_assert.svh
rtl/imf_ram_sp.sv ../rtl/imf_ram_sp.sv
rtl/imf_regs_tab.sv ../rtl/imf_regs_tab.sv
rtl/imf_regs_ctrl.sv ../rtl/imf_regs_ctrl.sv
rtl/imf_regs.sv ../rtl/imf_regs.sv
formal/imf_commit_props.sv imf_commit_props.sv
formal/imf_commit_bind.sv imf_commit_bind.sv
formal/imf_commit_fv.sv imf_commit_fv.sv
