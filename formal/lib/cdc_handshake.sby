# cdc_handshake between two free clocks, each side reset by its own reset_sync
# from one pin: the word loads at every load, in reset too; requests decided at
# most once, whole, never after a reset, not overtaken; loads in reset never;
# outputs change only at dst_clk edges. reset_op: the pin moves at any time;
# one_reset: once; cover: the reset cases. Run here: sby -f cdc_handshake.sby
[tasks]
reset_op
one_reset
cover

[options]
reset_op: mode prove
one_reset: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
reset_op: abc pdr
one_reset: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal -sv cdc_handshake_formal_step.sv
reset_op: read_slang --top cdc_handshake_formal reset_sync.sv sync_2ff.sv cdc_handshake.sv cdc_handshake_formal.sv
one_reset: read_slang -D ONE_RESET --top cdc_handshake_formal reset_sync.sv sync_2ff.sv cdc_handshake.sv cdc_handshake_formal.sv
cover: read_slang -D COVER --top cdc_handshake_formal reset_sync.sv sync_2ff.sv cdc_handshake.sv cdc_handshake_formal.sv
prep -top cdc_handshake_formal

[files]
../../rtl/lib/reset_sync.sv
../../rtl/lib/sync_2ff.sv
../../rtl/lib/cdc_handshake.sv
cdc_handshake_formal.sv
cdc_handshake_formal_step.sv
