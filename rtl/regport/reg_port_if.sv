// reg_port_if: the companion register port. Strobes last one clock; read data
// is combinational in the read strobe's clock and 0 outside read strobes.
interface reg_port_if #(
    parameter int unsigned ADDR_WIDTH = 4
);
  import reg_port_pkg::*;

  if (ADDR_WIDTH < RegAddrWidthMin || ADDR_WIDTH > RegAddrWidthMax) begin : g_bad_addr_width
    $error("register port ADDR_WIDTH must be %0d..%0d", RegAddrWidthMin, RegAddrWidthMax);
  end

  logic [  ADDR_WIDTH-1:0] addr;
  logic [RegDataWidth-1:0] wdata;
  logic                    write;
  logic                    read;
  logic [RegDataWidth-1:0] rdata;

  modport master(output addr, output wdata, output write, output read, input rdata);
  modport slave(input addr, input wdata, input write, input read, output rdata);
  modport monitor(input addr, input wdata, input write, input read, input rdata);
endinterface
