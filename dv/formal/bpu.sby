[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8
multiclock off

[engines]
prove: abc pdr
cover: smtbmc yices

# The table and stage arrays are cut to free values, since the timing
# properties must hold for any contents.
[script]
read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_bpu rtl/flu_pkg.sv rtl/flu_bpu_pkg.sv dv/macros/fakeram7_256x256.sv dv/macros/fakeram_256x64.sv dv/macros/fakeram_512x8.sv rtl/flu_ram_sp.sv rtl/flu_ram_flop.sv rtl/flu_l0_btb.sv rtl/flu_btb.sv rtl/flu_tage.sv rtl/flu_ind_pred.sv rtl/flu_ras.sv rtl/flu_bpu_bp2.sv rtl/flu_bpu.sv dv/formal/flu_bpu_props.sv dv/formal/flu_bpu_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_bpu.sv
prep -top flu_bpu
memory_collect
delete t:$mem_v2
setundef -undriven -anyseq
flatten
opt_clean

[files]
rtl/flu_assert.svh rtl/flu_assert.svh
rtl/flu_pkg.sv rtl/flu_pkg.sv
rtl/flu_bpu_pkg.sv rtl/flu_bpu_pkg.sv
dv/macros/fakeram7_256x256.sv dv/macros/fakeram7_256x256.sv
dv/macros/fakeram_256x64.sv dv/macros/fakeram_256x64.sv
dv/macros/fakeram_512x8.sv dv/macros/fakeram_512x8.sv
rtl/flu_ram_sp.sv rtl/flu_ram_sp.sv
rtl/flu_ram_flop.sv rtl/flu_ram_flop.sv
rtl/flu_l0_btb.sv rtl/flu_l0_btb.sv
rtl/flu_btb.sv rtl/flu_btb.sv
rtl/flu_tage.sv rtl/flu_tage.sv
rtl/flu_ind_pred.sv rtl/flu_ind_pred.sv
rtl/flu_ras.sv rtl/flu_ras.sv
rtl/flu_bpu_bp2.sv rtl/flu_bpu_bp2.sv
rtl/flu_bpu.sv rtl/flu_bpu.sv
dv/formal/flu_formal.svh dv/formal/flu_formal.svh
dv/formal/flu_bpu_props.sv dv/formal/flu_bpu_props.sv
dv/formal/flu_bpu_bind.sv dv/formal/flu_bpu_bind.sv
dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset.sv
dv/formal/flu_formal_reset_bind_bpu.sv dv/formal/flu_formal_reset_bind_bpu.sv
