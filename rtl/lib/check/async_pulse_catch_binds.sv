// async_pulse_catch_binds: attaches the pulse-capture checker to every
// async_pulse_catch.
bind async_pulse_catch async_pulse_catch_checker u_async_pulse_catch_checker (
    .clk      (clk),
    .rst      (rst),
    .pulse_n  (pulse_n),
    .capture_q(capture_q),
    .clear    (clear),
    .caught   (caught)
);
