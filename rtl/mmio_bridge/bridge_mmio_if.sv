// bridge_mmio_if: the sequencer side of the bridge: the three MMIO values it
// reads, the CMD write event, and the field write port with its lost pulse.
interface bridge_mmio_if;

  logic       cmd_event;  // mmio_write_event of CMD
  logic [7:0] cmd_value;
  logic [7:0] addr_value;
  logic [7:0] wdata_value;
  logic [4:0] field_addr;
  logic [7:0] field_data;
  logic       field_strobe;
  logic       field_lost;  // the field strobe of the previous clock lost

  modport seq(
      input cmd_event,
      input cmd_value,
      input addr_value,
      input wdata_value,
      output field_addr,
      output field_data,
      output field_strobe,
      input field_lost
  );
  modport monitor(
      input cmd_event,
      input cmd_value,
      input addr_value,
      input wdata_value,
      input field_addr,
      input field_data,
      input field_strobe,
      input field_lost
  );
endinterface
