"""Cover points of the test plan (doc/verification.rst) and their bins, collected by the
benches. A bin is marked either where the harness observes the event (a NAK code sent, a
command ACKed, an instruction retired or faulted, as checked against the models) or at the
end of the directed test that checks the case, once its checks have passed. Each bin is
printed once per run as "COVER <id> <bin> 1"; make coverage sums every bench's log and
reports a point hit when all of its bins below are."""

from model import frame_model as fm
from model import isa_model

_BYTE_WITH_D = sorted(isa_model.BYTE_MNEMONICS.values())
_MNEMONICS = ([f"{name}_d{d}" for name in _BYTE_WITH_D for d in (0, 1)]
              + sorted(isa_model.BIT_MNEMONICS.values())
              + ["NOP", "RETURN", "RETFIE", "MOVLB", "MOVWF", "CLRF", "CLRW", "GOTO", "CALL",
                 "MOVLW", "RETLW", "IORLW", "ANDLW", "XORLW", "SUBLW", "ADDLW"])
_FLAGS = [f"{flag}_{edge}" for flag in ("C", "DC", "Z", "N", "OV", "DE") for edge in ("set", "cleared")]
# Commands legal while the core runs (the others need it halted).
_RUNNING_COMMANDS = {fm.CmdInfo, fm.CmdHalt, fm.CmdRun, fm.CmdResetCore, fm.CmdStatus,
                     fm.CmdRegRead, fm.CmdMmioRead, fm.CmdMmioWrite}

BINS = {
    "UART-1": ["baud-2", "baud0", "baud+2"],
    "UART-2": ["width1", "width2", "width3"],
    "UART-3": ["false_start", "framing_error", "break", "rearm_false_start",
               "rearm_framing_error", "rearm_break"],
    "UART-4": ["overrun", "reset_in_character"],
    "UART-5": ["resume_after_stop", "resume_after_false_start", "glitch_into_next_start",
               "restart_after_idle_glitch", "no_restart_short_high"],
    "CRC-1": ["every_legal_len", "len_over_34"],
    "FRM-1": [name for code, name in sorted(fm.STATUS_NAMES.items()) if code != fm.StatusAck],
    "FRM-2": ["timeout", "idle_gap_restarted"],
    "FRM-3": [name for code, name in sorted(fm.COMMAND_NAMES.items())
              if code not in fm.READ_COMMANDS],
    "FRM-4": ["busy_owed", "second_dropped"],
    "FRM-5": ["sof_in_payload", "non_sof_between_frames"],
    "CMD-1": [f"{name}_{state}" for code, name in sorted(fm.COMMAND_NAMES.items())
              for state in ("halted", "running") if state == "halted" or code in _RUNNING_COMMANDS],
    "CMD-2": ["at_limit", "beyond_limit"],
    "CMD-3": ["one_word", "sixteen_words", "at_2048_minus_n"],
    "ISA-1": _MNEMONICS + _FLAGS,
    "ISA-2": ["every_range", "squashed_slot"],
    "ISA-3": ["each_class"],
    "ISA-4": ["indf_every_bank_pair", "range_direct_read", "range_direct_write",
              "range_indirect_read", "range_indirect_write"],
    "ISA-5": ["pcl_write", "pch_write", "page_wrap", "pc_wrap"],
    "IRQ-1": ["pin0", "pin1", "pin2", "pin3", "ie_if_gie0", "ie_if_gie1"],
    "IRQ-2": [f"phase{phase}" for phase in range(1, 9)],
    "IRQ-3": ["inside_nothing_pending", "inside_flag_pending", "outside"],
    "IRQ-4": ["sweep_both_limits"],
    "RUN-1": ["halt_each_phase", "halt_on_skip", "halt_with_interrupt_entry"],
    "RUN-2": ["step_each_class", "step_into_interrupt_entry", "step_that_faults"],
    "RUN-3": ["core_reset_each_phase", "boot_strap_0", "boot_strap_1"],
    "RUN-4": [name for code, name in sorted(isa_model.FAULT_NAMES.items())
              if code != isa_model.FAULT_NONE],
    "MMIO-1": ["cpu_host", "host_field", "cpu_field", "all_three"],
    "MMIO-2": ["cpu_write", "cpu_read", "host_write", "host_read"],
    # Release additions: a bin for each RAM size, each halt cause read by STATUS, and
    # otherwise the directed test that checks the point.
    "INIT-1": ["banks1", "banks2", "banks16"],
    "INIT-2": ["test_first_fetch_after_initialization"],
    "INIT-3": ["test_ram_and_stack_defined_after_reset"],
    "PAR-1": ["test_each_reading_class_faults"],
    "PAR-2": ["test_inversion_arm", "test_host_read_range_with_bad_byte"],
    "PAR-3": ["test_overwrite_and_squashed_read"],
    "PAR-4": ["test_host_read_range_with_bad_byte"],
    "PAR-5": ["test_inversion_arm"],
    "PAR-6": ["test_random_streams_over_bad_bytes"],
    "BRK-1": ["test_breakpoint_in_a_loop"],
    "BRK-2": ["test_breakpoints_around_a_skip"],
    "BRK-3": ["test_breakpoint_on_the_interrupt_vector"],
    "BRK-4": ["test_breakpoint_and_halt_frame_at_one_boundary"],
    "BRK-5": ["test_breakpoint_on_a_faulting_instruction"],
    "BRK-6": ["test_step_onto_and_off_a_breakpoint_and_both_on_one_address"],
    "BRK-7": ["test_step_onto_and_off_a_breakpoint_and_both_on_one_address"],
    "HC-1": [name for _, name in sorted(isa_model.HALT_CAUSE_NAMES.items())],
    "ATOM-1": ["test_pc_pair_never_torn"],
    "OWN-1": ["test_back_to_back_prog_writes"],
}
RUNNING_COMMANDS = _RUNNING_COMMANDS

_printed = set()


def hit(cover_id, *names):
    """Mark bins of a cover point; each is printed once per run."""
    for name in names:
        if name not in BINS[cover_id]:
            raise KeyError(f"cover point {cover_id} has no bin {name}")
        if (cover_id, name) not in _printed:
            _printed.add((cover_id, name))
            print(f"COVER {cover_id} {name} 1")
