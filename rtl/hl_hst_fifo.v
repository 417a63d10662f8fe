// Event buffer with registered first entries and a late pop

module hl_hst_fifo #(
    parameter integer DEPTH = 8,
    parameter integer WIDTH = 59,
    parameter integer REGISTERED_HEAD = 0
) (
    input              clk,
    input              rst_n,
    input              flush,
    input              push,
    input  [WIDTH-1:0] push_data,
    input              pop,
    output             head_valid,
    output [WIDTH-1:0] head_data,
    output             next_valid,
    output [WIDTH-1:0] next_data,
    output [WIDTH-1:0] last_head_data,
    output             full,
    output             drop,
    output             empty
);

  // A pop is decided late in its clock by the reader's compares, so it only
  // sets pending_reg, and the entries move in the clock after. Until then the
  // outputs skip the popped entry. The first three entries are registers and
  // the rest wait in slots between two pointers. Registers and slots hold
  // DEPTH + 1 entries, those the outputs show and a popped head that has not
  // moved out yet. Every push is written at the write pointer whether it is
  // taken or not, because that slot is free or moves out in the same clock.
  // With REGISTERED_HEAD set, the head and next outputs come from registers
  // loaded with what the pending flag would select in the next clock, so the
  // pop picks their inputs and the pending flag is off the reader's paths.
  localparam integer SLOTS = DEPTH - 2;
  localparam integer POINTER_WIDTH = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam integer LAST_INDEX = SLOTS - 1;
  localparam [POINTER_WIDTH-1:0] LAST_SLOT = LAST_INDEX[POINTER_WIDTH-1:0];
  localparam [POINTER_WIDTH-1:0] FIRST_SLOT = {POINTER_WIDTH{1'b0}};

  reg  [        DEPTH-1:0] valid_reg;
  reg                      pending_reg;
  reg  [        WIDTH-1:0] first_reg;
  reg  [        WIDTH-1:0] second_reg;
  reg  [        WIDTH-1:0] third_reg;
  reg  [        WIDTH-1:0] slot_reg          [0:SLOTS-1];
  reg  [POINTER_WIDTH-1:0] read_pointer_reg;
  reg  [POINTER_WIDTH-1:0] write_pointer_reg;
  wire [POINTER_WIDTH-1:0] write_pointer_step;
  wire [POINTER_WIDTH-1:0] write_pointer_held;
  wire [POINTER_WIDTH-1:0] write_pointer_popped;
  reg  [        DEPTH-1:0] valid_held;
  reg  [        DEPTH-1:0] valid_popped;
  reg  [        WIDTH-1:0] fourth_data;
  reg  [        WIDTH-1:0] first_next;
  reg  [        WIDTH-1:0] second_next;
  reg  [        WIDTH-1:0] third_next;
  wire                     pending_next;
  wire                     shift;
  integer                  index;
  integer                  slot;

  // Pop takes the head off, and a push fills the first free place after the
  // pop. A push into a full buffer is refused unless the same clock pops.
  // valid_reg counts the entries that the outputs show. The next count is
  // formed both with and without the pop, which then only picks one.
  assign shift = pop && valid_reg[0];
  assign drop  = push && valid_reg[DEPTH-1] && !shift;

  always @(*) begin
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (index == 0) begin
        valid_held[index] = valid_reg[index] || (push && !valid_reg[DEPTH-1]);
      end else begin
        valid_held[index] = valid_reg[index] || (push && !valid_reg[DEPTH-1] && valid_reg[index-1]);
      end
      if (index == DEPTH - 1) begin
        valid_popped[index] = push && valid_reg[index];
      end else begin
        valid_popped[index] = valid_reg[index+1] || (push && valid_reg[index]);
      end
    end
  end

  assign pending_next = rst_n && !flush && shift;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg   <= {DEPTH{1'b0}};
      pending_reg <= 1'b0;
    end else begin
      valid_reg   <= shift ? valid_popped : valid_held;
      pending_reg <= pending_next;
    end
  end

  // Step the pointers. A push lands in the slots behind three entries.
  assign write_pointer_step = (write_pointer_reg == LAST_SLOT) ? FIRST_SLOT : write_pointer_reg + 1'b1;
  assign write_pointer_held = (push && valid_reg[2] && !valid_reg[DEPTH-1]) ? write_pointer_step :
                                                                              write_pointer_reg;
  assign write_pointer_popped = (push && valid_reg[2]) ? write_pointer_step : write_pointer_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_pointer_reg  <= FIRST_SLOT;
      write_pointer_reg <= FIRST_SLOT;
    end else begin
      if (pending_reg && valid_reg[2]) begin
        read_pointer_reg <= (read_pointer_reg == LAST_SLOT) ? FIRST_SLOT : read_pointer_reg + 1'b1;
      end
      write_pointer_reg <= shift ? write_pointer_popped : write_pointer_held;
    end
  end

  // Write every push at the write pointer
  always @(posedge clk) begin
    if (push) begin
      slot_reg[write_pointer_reg] <= push_data;
    end
  end

  // Read the slot at the read pointer by comparing it with each slot number,
  // so a pointer value past the last slot reads zeros and never an entry
  // outside the array
  always @(*) begin
    fourth_data = {WIDTH{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      fourth_data = fourth_data | ({WIDTH{read_pointer_reg == slot[POINTER_WIDTH-1:0]}} & slot_reg[slot]);
    end
  end

  // Move the first entries by the pending pop, and place a push behind them
  always @(*) begin
    if (!valid_reg[0]) begin
      first_next = push_data;
    end else if (pending_reg) begin
      first_next = second_reg;
    end else begin
      first_next = first_reg;
    end

    if (!valid_reg[1]) begin
      second_next = push_data;
    end else if (pending_reg) begin
      second_next = third_reg;
    end else begin
      second_next = second_reg;
    end

    if (!valid_reg[2]) begin
      third_next = push_data;
    end else if (pending_reg) begin
      third_next = fourth_data;
    end else begin
      third_next = third_reg;
    end
  end

  always @(posedge clk) begin
    first_reg  <= first_next;
    second_reg <= second_next;
    third_reg  <= third_next;
  end

  // Show the head and the next entry
  generate
    if (REGISTERED_HEAD != 0) begin : g_head_register
      reg [WIDTH-1:0] head_reg;
      reg [WIDTH-1:0] next_reg;

      always @(posedge clk) begin
        head_reg <= pending_next ? second_next : first_next;
        next_reg <= pending_next ? third_next : second_next;
      end

      assign head_data = head_reg;
      assign next_data = next_reg;
    end else begin : g_head_select
      assign head_data = pending_reg ? second_reg : first_reg;
      assign next_data = pending_reg ? third_reg : second_reg;
    end
  endgenerate

  assign head_valid = valid_reg[0];
  assign next_valid = valid_reg[1];

  // The head of the clock before, popped or not, is still in first_reg
  assign last_head_data = first_reg;
  assign full           = valid_reg[DEPTH-1];
  assign empty          = !valid_reg[0];

endmodule
