// uart_rx_if: characters from uart_rx. Every character or line error is one
// valid/ready beat; framing_error and line_break mark a beat with no data.
// overrun marks the first beat after one or more characters were lost.
interface uart_rx_if;
  logic       valid;
  logic       ready;
  logic [7:0] data;
  logic       framing_error;  // stop bit voted low
  logic       line_break;  // line low through a whole character
  logic       overrun;  // a character completed while the last was not taken
  logic       line_active;  // a character is in progress, or the line is not yet re-armed

  modport source(
      output valid,
      output data,
      output framing_error,
      output line_break,
      output overrun,
      output line_active,
      input ready
  );
  modport sink(
      input valid,
      input data,
      input framing_error,
      input line_break,
      input overrun,
      input line_active,
      output ready
  );
endinterface
