// mmio_field_if: the field side of mmio_regs, tied to the top-level pins:
// the register values, the event strobes, and the field write port.
interface mmio_field_if;
  import overseer_pkg::*;

  logic [MmioCount-1:0][DataWidth-1:0] value;
  logic [MmioCount-1:0]                write_event;  // CPU or host write, one clock
  logic [MmioCount-1:0]                read_event;  // CPU or host read, one clock
  logic [          4:0]                field_addr;  // 22..31; other addresses are ignored
  logic [          7:0]                field_data;
  logic                                field_strobe;
  logic                                field_lost;  // the field write lost to the CPU or host

  modport regs(
      output value,
      output write_event,
      output read_event,
      output field_lost,
      input field_addr,
      input field_data,
      input field_strobe
  );
  modport pins(
      input value,
      input write_event,
      input read_event,
      input field_lost,
      output field_addr,
      output field_data,
      output field_strobe
  );
endinterface
