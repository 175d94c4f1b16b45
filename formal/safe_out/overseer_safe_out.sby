# In the safe state every output equals its safe value (also while the safe
# request or the reset forces it), no exit while a cause is active, no exit
# but by the unlock, and a safe request held by its capture flop until the
# safe state holds it, on overseer_safe_out with its synchronizers, the
# capture wrapper, two fault inputs and outputs of both safe values:
# k-induction with every pin free after an initial reset; the cover task
# reaches the unlock, a pulse, each fault and each request.
# Run from this directory: sby -f overseer_safe_out.sby
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang --top overseer_safe_out -G SAFE_VALUE=8'hA5 reg_port_pkg.sv reg_port_if.sv sync_2ff.sv reset_sync.sv async_pulse_catch.sv safe_out_pkg.sv safe_out_if.sv safe_out_regs.sv safe_out_ctrl.sv safe_out_gate.sv overseer_safe_out.sv safe_out_cause_ref.sv safe_out_ctrl_props.sv safe_out_regs_props.sv safe_out_top_props.sv safe_out_catch_props.sv safe_out_props_bind.sv
prep -top overseer_safe_out

[files]
../../rtl/regport/reg_port_pkg.sv
../../rtl/regport/reg_port_if.sv
../../rtl/lib/sync_2ff.sv
../../rtl/lib/reset_sync.sv
../../rtl/lib/async_pulse_catch.sv
../../rtl/safe_out/safe_out_pkg.sv
../../rtl/safe_out/safe_out_if.sv
../../rtl/safe_out/safe_out_regs.sv
../../rtl/safe_out/safe_out_ctrl.sv
../../rtl/safe_out/safe_out_gate.sv
../../rtl/safe_out/overseer_safe_out.sv
../../rtl/safe_out/check/safe_out_cause_ref.sv
safe_out_ctrl_props.sv
safe_out_regs_props.sv
safe_out_top_props.sv
safe_out_catch_props.sv
safe_out_props_bind.sv
