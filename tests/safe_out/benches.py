"""Unit benches of overseer_safe_out on its flat top: the directed tests and the random
command sequences, at the default parameters (8 outputs, safe value 0, 2 fault inputs)
and at 3 outputs with safe value 0b101 and 1 fault input (both gate kinds), and the
directed tests at 8 outputs with safe value 0xA5 and 8 fault inputs, each on its own fixed
seed."""

SAFE_OUT_LISTS = ["rtl/safe_out/safe_out.f", "rtl/safe_out/check.f"]
SMALL = {"OUTPUTS": 3, "SAFE_VALUE": 0b101, "FAULT_INPUTS": 1}
MIXED = {"OUTPUTS": 8, "SAFE_VALUE": 0xA5, "FAULT_INPUTS": 8}

BENCHES = [
    dict(name="safe_out_o8", toplevel="overseer_safe_out", test_module="test_safe_out",
         file_lists=SAFE_OUT_LISTS, seed=6401, timeout_s=300),
    dict(name="safe_out_o3", toplevel="overseer_safe_out", test_module="test_safe_out",
         file_lists=SAFE_OUT_LISTS, parameters=SMALL, seed=6402, timeout_s=300),
    dict(name="safe_out_o8_a5", toplevel="overseer_safe_out", test_module="test_safe_out",
         file_lists=SAFE_OUT_LISTS, parameters=MIXED, seed=6405, timeout_s=300),
    dict(name="safe_out_random_o8", toplevel="overseer_safe_out",
         test_module="test_safe_out_random", file_lists=SAFE_OUT_LISTS, seed=6403,
         timeout_s=300),
    dict(name="safe_out_random_o3", toplevel="overseer_safe_out",
         test_module="test_safe_out_random", file_lists=SAFE_OUT_LISTS, parameters=SMALL,
         seed=6404, timeout_s=300),
]
