// core_wb_if: the writeback bus of Q4, driven by the register file from the
// ALU result of Q4, with the destination decoded for the special registers
// that live in other units (PCL, PCH, INTCON).
interface core_wb_if;
  import overseer_pkg::*;

  logic [   DataWidth-1:0] data;  // ALU result of the instruction
  logic                    skip;  // the instruction skips the next one
  logic                    write_pcl;
  logic                    write_pch;
  logic                    write_intcon;
  logic                    gie_next;  // STATUS.GIE after the instruction's own writes
  // Destination of the file-register write, for the observation points
  logic                    file_write;
  logic                    file_is_ram;
  logic [RamAddrWidth-1:0] file_addr;  // RAM physical address or SFR number
  logic [   DataWidth-1:0] file_value;  // for STATUS the final STATUS value

  modport regfile(
      output data,
      output skip,
      output write_pcl,
      output write_pch,
      output write_intcon,
      output gie_next,
      output file_write,
      output file_is_ram,
      output file_addr,
      output file_value
  );
  modport pcstack(  // pc_stack
      input data,
      input skip,
      input write_pcl,
      input write_pch
  );
  modport irq(  // irq_ctrl
      input data,
      input write_intcon,
      input gie_next
  );
endinterface
