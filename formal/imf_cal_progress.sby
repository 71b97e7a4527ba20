# Calibration pass end, state bounds by k-induction of depth 4

[options]
mode prove
depth 4
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top imf_cal_fv rtl/imf_pkg.sv rtl/imf_ram_sp.sv rtl/imf_cal_div.sv rtl/imf_cal_sqrt.sv rtl/imf_cal_err.sv rtl/imf_cal_acc.sv rtl/imf_cal_upd.sv rtl/imf_cal.sv formal/imf_cal_props.sv formal/imf_cal_bind.sv formal/imf_cal_fv.sv
prep -top imf_cal_fv

[files]
rtl/imf_pkg.sv ../rtl/imf_pkg.sv
rtl/imf_assert.svh ../rtl/imf_assert.svh
rtl/imf_ram_sp.sv ../rtl/imf_ram_sp.sv
rtl/imf_cal_div.sv ../rtl/imf_cal_div.sv
rtl/imf_cal_sqrt.sv ../rtl/imf_cal_sqrt.sv
rtl/imf_cal_err.sv ../rtl/imf_cal_err.sv
rtl/imf_cal_acc.sv ../rtl/imf_cal_acc.sv
rtl/imf_cal_upd.sv ../rtl/imf_cal_upd.sv
rtl/imf_cal.sv ../rtl/imf_cal.sv
formal/imf_cal_props.sv imf_cal_props.sv
formal/imf_cal_bind.sv imf_cal_bind.sv
formal/imf_cal_fv.sv imf_cal_fv.sv
