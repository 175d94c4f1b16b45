// reg_port_checker: the register port protocol seen from either side: never
// a write and a read in one clock, and no read data outside a read strobe.
// Nothing is checked before the first edge in reset.
module reg_port_checker
  import reg_port_pkg::*;
#(
    parameter int unsigned ADDR_WIDTH = 4
) (
    input logic                    clk,
    input logic                    rst,
    input logic [  ADDR_WIDTH-1:0] addr,
    input logic [RegDataWidth-1:0] wdata,
    input logic                    write,
    input logic                    read,
    input logic [RegDataWidth-1:0] rdata
);

  // Checked from the second edge after the first edge in reset (check_start).
  bit started;
  check_start u_check_start (
      .clk    (clk),
      .rst    (rst),
      .started(started)
  );

  a_one_strobe :
  assert property (@(posedge clk) disable iff (rst || !started) !(write && read))
  else $error("reg_port: write and read strobes in the same clock");

  a_rdata_idle :
  assert property (@(posedge clk) disable iff (rst || !started) !read |-> rdata == '0)
  else $error("reg_port: read data not 0 outside a read strobe");

  c_write :
  cover property (@(posedge clk) disable iff (rst) write);
  c_read :
  cover property (@(posedge clk) disable iff (rst) read);
  c_write_then_read :
  cover property (@(posedge clk) disable iff (rst) write ##1 read);
  c_back_to_back_reads :
  cover property (@(posedge clk) disable iff (rst) read ##1 read);
  // The data bus matters only with a strobe; it is observed for coverage.
  c_write_ff :
  cover property (@(posedge clk) disable iff (rst) write && (wdata == 8'hFF));
  c_read_addr_max :
  cover property (@(posedge clk) disable iff (rst) read && (&addr));

endmodule
