# APB slave of the register file, bounded to 16 clocks

[options]
mode bmc
depth 16

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top imf_regs_fv rtl/imf_pkg.sv rtl/imf_ram_sp.sv rtl/imf_regs_tab.sv rtl/imf_regs_ctrl.sv rtl/imf_regs.sv formal/imf_apb_props.sv formal/imf_regs_fv.sv
prep -top imf_regs_fv

[files]
rtl/imf_pkg.sv ../rtl/imf_pkg.sv
rtl/imf_assert.svh ../rtl/imf_assert.svh
rtl/imf_ram_sp.sv ../rtl/imf_ram_sp.sv
rtl/imf_regs_tab.sv ../rtl/imf_regs_tab.sv
rtl/imf_regs_ctrl.sv ../rtl/imf_regs_ctrl.sv
rtl/imf_regs.sv ../rtl/imf_regs.sv
formal/imf_apb_props.sv imf_apb_props.sv
formal/imf_regs_fv.sv imf_regs_fv.sv
