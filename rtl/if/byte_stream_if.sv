// byte_stream_if: a byte stream with valid/ready; a beat moves in a clock
// where both are high. Data holds while valid waits for ready.
interface byte_stream_if;
  logic       valid;
  logic       ready;
  logic [7:0] data;

  modport source(output valid, output data, input ready);
  modport sink(input valid, input data, output ready);
endinterface
