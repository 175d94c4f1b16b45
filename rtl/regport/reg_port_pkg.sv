// reg_port_pkg: widths shared by every companion block's register port.
package reg_port_pkg;

  localparam int unsigned RegDataWidth = 8;
  localparam int unsigned RegAddrWidthMin = 4;
  localparam int unsigned RegAddrWidthMax = 6;

endpackage
