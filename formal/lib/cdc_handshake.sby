# cdc_handshake between two free clocks: each load delivered exactly once,
# and no load while the destination may sample (PDR, multiclock).
# Run from this directory: sby -f cdc_handshake.sby
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang --top cdc_handshake_formal sync_2ff.sv cdc_handshake.sv cdc_handshake_formal.sv
prep -top cdc_handshake_formal

[files]
../../rtl/lib/sync_2ff.sv
../../rtl/lib/cdc_handshake.sv
cdc_handshake_formal.sv
