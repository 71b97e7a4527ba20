# Cascade correction timing, full size, k-induction of depth 4

[options]
mode prove
depth 4
multiclock off

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top imf_cpc_track_fv rtl/imf_cpc_pkg.sv rtl/imf_sync_reset.sv rtl/imf_cpc_track.sv formal/imf_cpc_track_props.sv formal/imf_cpc_track_bind.sv formal/imf_cpc_track_fv.sv
prep -top imf_cpc_track_fv

[files]
rtl/imf_cpc_pkg.sv ../rtl/imf_cpc_pkg.sv
rtl/imf_assert.svh ../rtl/imf_assert.svh
rtl/imf_sync_reset.sv ../rtl/imf_sync_reset.sv
rtl/imf_cpc_track.sv ../rtl/imf_cpc_track.sv
formal/imf_cpc_track_props.sv imf_cpc_track_props.sv
formal/imf_cpc_track_bind.sv imf_cpc_track_bind.sv
formal/imf_cpc_track_fv.sv imf_cpc_track_fv.sv
