// Stream compression checker

module hl_cmp_checker #(
    parameter int TIME_WIDTH = 58
) (
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic        compress,
    input logic        release_held,
    input logic        in_0_valid,
    input logic [63:0] in_0_record,
    input logic        in_1_valid,
    input logic [63:0] in_1_record,
    input logic        in_ready,
    input logic        out_0_valid,
    input logic [63:0] out_0_record,
    input logic        out_1_valid,
    input logic [63:0] out_1_record,
    input logic [ 1:0] held_count,
    input logic        idle
);

  localparam logic [2:0] KIND_ROLLOVER = 3'd1;
  localparam logic [2:0] KIND_OVERFLOW = 3'd2;
  localparam logic [2:0] KIND_TRIPLE = 3'd3;
  localparam logic [2:0] KIND_PAIR = 3'd4;
  localparam logic [2:0] KIND_SINGLE = 3'd5;
  localparam int BLOCK_RECORDS = 32;

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Port rules of the contract
  assert_in_1_alone :
  assert property (in_1_valid |-> in_0_valid)
  else $error("hl_cmp_checker: in_1_valid without in_0_valid");
  assert_out_1_alone :
  assert property (out_1_valid |-> out_0_valid)
  else $error("hl_cmp_checker: out_1_valid without out_0_valid");
  assert_one_tag_in :
  assert property (in_0_valid && in_1_valid && in_ready |-> in_0_record[63] || in_1_record[63])
  else $error("hl_cmp_checker: two tags offered in one clock");
  assert_held_count :
  assert property (held_count <= 2'd2)
  else $error("hl_cmp_checker: held_count %0d", held_count);
  assert_idle_held :
  assert property (idle |-> held_count == 2'd0)
  else $error("hl_cmp_checker: idle with %0d tags held", held_count);
  assert_outputs_known :
  assert property (!$isunknown({out_0_valid, out_1_valid, in_ready, held_count, idle}))
  else $error("hl_cmp_checker: control output unknown");

  // Records taken and not yet seen in the decoded output
  logic   [          63:0] pending         [$];
  logic   [TIME_WIDTH-1:0] reference;
  bit                      reference_known;
  longint                  records_in;
  longint                  records_out;
  int                      taken_last;
  longint                  out_number;
  bit                      anchored;
  bit                      compress_seen;
  longint                  clock_number;
  bit                      was_reset;
  int                      log_file;

  // Totals for the summary
  longint                  total_in;
  longint                  total_out;
  longint                  tags_in;
  longint                  kinds           [8];
  longint                  full_tags_out;
  longint                  clears;
  longint                  releases;
  longint                  mode_changes;
  longint                  dropped;
  int                      error_count;

  function automatic void fail(string text);
    error_count++;
    $error("hl_cmp_checker: %s", text);
  endfunction

  function automatic logic [63:0] tag_record(logic falling, logic [3:0] channel,
                                             logic [TIME_WIDTH-1:0] time_value);
    logic [63:0] record;
    record = '0;
    record[62] = falling;
    record[61:58] = channel;
    record[TIME_WIDTH-1:0] = time_value;
    return record;
  endfunction

  // Compare one decoded record with the oldest record taken
  function automatic void expect_record(logic [63:0] decoded, longint number);
    logic [63:0] taken;
    if (pending.size() == 0) begin
      fail($sformatf(
           "output record %0d (%016h) decodes to a record that was never taken", number, decoded));
      return;
    end
    taken = pending.pop_front();
    if (decoded !== taken)
      fail($sformatf(
           "output record %0d decodes to %016h, the input was %016h", number, decoded, taken));
  endfunction

  function automatic void expect_entry(logic falling, logic [4:0] channel, logic [23:0] delta,
                                       longint number);
    logic [TIME_WIDTH-1:0] next_time;
    if (channel[4])
      fail($sformatf("output record %0d has an entry with channel bit 4 set", number));
    next_time = reference + TIME_WIDTH'(delta);
    reference = next_time;
    expect_record(tag_record(falling, channel[3:0], next_time), number);
  endfunction

  // Decode one output record as the host does
  function automatic void take_output(logic [63:0] record);
    logic   [2:0] kind;
    longint       number;
    number = out_number;
    records_out++;
    total_out++;
    if (records_out > records_in)
      fail($sformatf("%0d records written since the clear, only %0d taken", records_out, records_in
           ));

    // First tag of each block is full
    if (out_number % longint'(BLOCK_RECORDS) == 0) anchored = 0;
    kind = record[62:60];
    if (!record[63]) begin
      anchored = 1;
      full_tags_out++;
      reference = record[TIME_WIDTH-1:0];
      reference_known = 1;
      expect_record(record, number);
    end else begin
      kinds[kind]++;
      case (kind)
        KIND_ROLLOVER, KIND_OVERFLOW: expect_record(record, number);
        KIND_TRIPLE, KIND_PAIR, KIND_SINGLE: begin
          if (!anchored)
            fail($sformatf(
                 "output record %0d is the first tag of its block and is coded (%016h)",
                 number,
                 record
                 ));
          anchored = 1;
          if (!reference_known) begin
            fail($sformatf("output record %0d is coded and no full tag gives its reference", number
                 ));
            reference_known = 1;
          end
          if (kind == KIND_TRIPLE) begin
            for (int index = 0; index < 3; index++)
            expect_entry(record[20*index+19], record[20*index+14+:5], 24'(record[20*index+:14]),
                         number);
          end else begin
            expect_entry(record[29], record[28:24], record[23:0], number);
            if (kind == KIND_PAIR) expect_entry(record[59], record[58:54], record[53:30], number);
            else if (record[59:30] != '0) fail($sformatf("single %0d has bits 59:30 set", number));
          end
        end
        default: fail($sformatf("output record %0d has reserved kind %0d", number, kind));
      endcase
    end
    if (log_file != 0) $fdisplay(log_file, "O %016h", record);
    out_number++;
  endfunction

  function automatic void take_input(logic [63:0] record);
    pending.push_back(record);
    records_in++;
    total_in++;
    if (!record[63]) tags_in++;
    if (log_file != 0) $fdisplay(log_file, "I %016h", record);
  endfunction

  // Start a new numbering at a clear or a reset; records inside the unit are dropped
  function automatic void restart();
    dropped += longint'(pending.size());
    pending.delete();
    records_in = 0;
    records_out = 0;
    taken_last = 0;
    out_number = 0;
    anchored = 0;
    reference_known = 0;
  endfunction

  initial begin
    string path;
    string folder;
    bit    named;
    bit    bare;
    bit    folder_given;

    // Log into a named file, or with a bare +CMP_LOG into the run's output folder
    log_file = 0;
    path = "";
    named = $value$plusargs("CMP_LOG=%s", path);
    bare = $test$plusargs("CMP_LOG");
    folder_given = $value$plusargs("OUT=%s", folder);
    if (!named && bare && folder_given) path = {folder, "/cmp.txt"};
    if (path != "") begin
      log_file = $fopen(path, "w");
      if (log_file == 0) $fatal(1, "hl_cmp_checker: cannot write %s", path);
    end
    restart();
    total_in = 0;
    total_out = 0;
    tags_in = 0;
    full_tags_out = 0;
    clears = 0;
    releases = 0;
    mode_changes = 0;
    dropped = 0;
    error_count = 0;
    clock_number = 0;
    was_reset = 1;
    compress_seen = 0;
    foreach (kinds[kind]) kinds[kind] = 0;
  end

  // One clock
  always @(posedge clk) begin
    automatic int taken_now = 0;
    automatic int old_records;
    clock_number++;
    if (!rst_n) begin
      was_reset = 1;
    end else begin
      automatic bit taking_0 = in_0_valid && in_ready;
      automatic bit taking_1 = in_1_valid && in_ready;
      automatic
      bit
      logged = was_reset || clear || release_held || compress !== compress_seen || taking_0 ||
          out_0_valid;
      if (log_file != 0 && logged)
        $fdisplay(
            log_file,
            "C %0d %0d %0d %0d %0d %0d",
            clock_number,
            was_reset || clear,
            compress,
            release_held,
            held_count,
            idle
        );
      if (was_reset) begin
        restart();
        clears++;
      end
      if (compress !== compress_seen) begin
        mode_changes++;
        if (compress) reference_known = 0;
      end
      compress_seen = compress;
      // Take the clock's records ahead of its outputs, since with compression
      // off a record passes through in the clock it is taken. A clear drops
      // the records of its own clock, and its outputs belong to the epoch
      // before it.
      if (!clear) begin
        if (taking_0) begin
          take_input(in_0_record);
          taken_now++;
        end
        if (taking_1) begin
          take_input(in_1_record);
          taken_now++;
        end
      end
      if (out_0_valid) take_output(out_0_record);
      if (out_1_valid) take_output(out_1_record);
      if (clear) begin
        restart();
        clears++;
        dropped += longint'(taking_0) + longint'(taking_1);
      end
      if (release_held) releases++;

      // Idle may lag by one clock, so it must leave nothing inside that was taken two clocks ago or earlier
      old_records = pending.size() - taken_now - taken_last;
      if (idle && old_records > 0)
        fail($sformatf("idle with %0d records taken and not written", old_records));
      taken_last = taken_now;
      was_reset  = 0;
    end
  end

  final begin
    $display("hl_cmp_checker: %0d records taken (%0d tags), %0d written", total_in, tags_in,
             total_out);
    $display(
        "hl_cmp_checker: %0d full tags, %0d triples, %0d pairs, %0d singles, %0d special records written",
        full_tags_out, kinds[KIND_TRIPLE], kinds[KIND_PAIR], kinds[KIND_SINGLE],
        kinds[KIND_ROLLOVER] + kinds[KIND_OVERFLOW]);
    $display(
        "hl_cmp_checker: %0d clears, %0d releases, %0d mode changes, %0d records dropped at clears, %0d errors",
        clears, releases, mode_changes, dropped, error_count);
    if (log_file != 0) $fclose(log_file);
  end

endmodule
