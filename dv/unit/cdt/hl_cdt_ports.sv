// Calibration unit signals

`include "hl_defs.vh"

interface hl_cdt_ports #(
  parameter int CHANNELS = 16
);

  localparam int LINES = `HL_LINES;

  // Register port and events
  logic                                       unit_request;
  logic                                       unit_write;
  logic [`HL_AXIL_ADDR_WIDTH-1:0]             unit_address;
  logic [`HL_AXIL_DATA_WIDTH-1:0]             unit_write_data;
  logic [`HL_AXIL_DATA_WIDTH/8-1:0]           unit_write_strobe;
  logic                                       unit_done;
  logic [`HL_AXIL_DATA_WIDTH-1:0]             unit_read_data;
  logic                                       unit_error;
  logic                                       soft_reset;
  logic                                       table_reset;
  logic                                       reset_busy;
  logic                                       done_event;
  logic                                       timeout_event;
  logic                                       error_event;

  // Channel state
  logic [CHANNELS-1:0]                        channel_enabled;
  logic [CHANNELS*`HL_OFFSET_WIDTH-1:0]       active_offset;

  // Hits and tags
  logic [CHANNELS-1:0]                        cal_enable;
  logic                                       cal_falling;
  logic [CHANNELS*LINES-1:0]                  cal_hit_valid;
  logic [CHANNELS*LINES*`HL_CODE_WIDTH-1:0]   cal_hit_code;
  logic [CHANNELS-1:0]                        host_cal_select;
  logic [CHANNELS-1:0]                        cal_select;
  logic [CHANNELS-1:0]                        cal_source;
  logic [CHANNELS-1:0]                        cal_tag_valid;
  logic [CHANNELS-1:0]                        cal_tag_falling;
  logic [CHANNELS*`HL_TIME_WIDTH-1:0]         cal_tag_time;

  // Host table port
  logic [CHANNELS-1:0]                        host_table_write_valid;
  logic [CHANNELS-1:0]                        host_window_write_valid;
  logic [CHANNELS-1:0]                        host_table_write_ready;
  logic [1:0]                                 host_table_write_line;
  logic [`HL_CODE_WIDTH-1:0]                  host_table_write_code;
  logic [`HL_TABLE_WIDTH-1:0]                 host_table_write_value;
  logic [`HL_CODE_WIDTH-1:0]                  host_window_write_window;
  logic [`HL_GUARD_WIDTH-1:0]                 host_window_write_guard;
  logic [CHANNELS-1:0]                        host_table_swap;

  // Channel table port
  logic [CHANNELS-1:0]                        table_write_valid;
  logic [CHANNELS-1:0]                        window_write_valid;
  logic [CHANNELS-1:0]                        table_write_ready;
  logic [1:0]                                 table_write_line;
  logic [`HL_CODE_WIDTH-1:0]                  table_write_code;
  logic [`HL_TABLE_WIDTH-1:0]                 table_write_value;
  logic [`HL_CODE_WIDTH-1:0]                  window_write_window;
  logic [`HL_GUARD_WIDTH-1:0]                 window_write_guard;
  logic [CHANNELS-1:0]                        table_swap;
  logic [CHANNELS-1:0]                        table_busy;
  logic [CHANNELS-1:0]                        active_version;

  // Offset load
  logic                                       offset_load;
  logic [CHANNELS-1:0]                        offset_load_mask;
  logic [CHANNELS*`HL_OFFSET_WIDTH-1:0]       proposed_offset;

  // Idle the register port and the host inputs
  function automatic void clear_host();
    unit_request = 1'b0;
    unit_write = 1'b0;
    unit_address = '0;
    unit_write_data = '0;
    unit_write_strobe = '0;
    soft_reset = 1'b0;
    table_reset = 1'b0;
    host_cal_select = '0;
    host_table_write_valid = '0;
    host_window_write_valid = '0;
    host_table_write_line = '0;
    host_table_write_code = '0;
    host_table_write_value = '0;
    host_window_write_window = '0;
    host_window_write_guard = '0;
    host_table_swap = '0;
  endfunction

endinterface
