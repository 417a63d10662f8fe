// Wander extreme deques

`include "hl_wnd_defs.vh"

module hl_wnd_deque (
    input                              clk,
    input                              rst_n,
    input                              clear,
    input                              start,
    input  [                      3:0] select,
    input                              minimum,
    input  [    `HL_WND_TE_WIDTH-1:0]  value,
    input  [ `HL_WND_INDEX_WIDTH-1:0]  index,
    output                             done,
    output [    `HL_WND_TE_WIDTH-1:0]  extreme
);

  localparam integer TE_WIDTH = `HL_WND_TE_WIDTH;
  localparam integer INDEX_WIDTH = `HL_WND_INDEX_WIDTH;
  localparam integer ADDR_WIDTH = `HL_WND_DEQUE_ADDR_WIDTH;
  localparam integer ENTRY_WIDTH = `HL_WND_DEQUE_ENTRY_WIDTH;
  localparam integer POINTER_WIDTH = ADDR_WIDTH - 1;
  localparam integer DEQUES = 32;
  localparam [POINTER_WIDTH-1:0] ONE = 1;
  localparam [POINTER_WIDTH-1:0] TWO = 2;
  localparam [POINTER_WIDTH-1:0] THREE = 3;

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_LOAD = 4'd1;
  localparam [3:0] STATE_BACK = 4'd2;
  localparam [3:0] STATE_READ = 4'd3;
  localparam [3:0] STATE_COMPARE = 4'd4;
  localparam [3:0] STATE_DECIDE = 4'd5;
  localparam [3:0] STATE_PUSH = 4'd6;
  localparam [3:0] STATE_FRONT_READ = 4'd7;
  localparam [3:0] STATE_FRONT = 4'd8;
  localparam [3:0] STATE_EXPIRE = 4'd9;
  localparam [3:0] STATE_REFILL_READ = 4'd10;
  localparam [3:0] STATE_REFILL = 4'd11;
  localparam [3:0] STATE_SAVE = 4'd12;

  reg  [              3:0] state_reg;
  reg  [              3:0] select_reg;
  reg                      minimum_reg;
  reg  [     TE_WIDTH-1:0] value_reg;
  reg  [  INDEX_WIDTH-1:0] index_reg;
  reg  [  ENTRY_WIDTH-1:0] write_data_reg;
  reg  [POINTER_WIDTH-1:0] head_reg;
  reg  [POINTER_WIDTH-1:0] tail_reg;
  reg  [POINTER_WIDTH-1:0] size_reg;
  reg  [POINTER_WIDTH-1:0] heads_reg          [0:DEQUES-1];
  reg  [POINTER_WIDTH-1:0] tails_reg          [0:DEQUES-1];
  reg  [  ENTRY_WIDTH-1:0] entry_reg;
  reg  [  ENTRY_WIDTH-1:0] front_entry_reg;
  reg                      pop_reg;
  reg                      fresh_reg;
  reg                      expired_reg;
  reg  [     TE_WIDTH-1:0] front_reg;
  reg  [     TE_WIDTH-1:0] extreme_reg;
  reg                      done_reg;

  // Region of each deque
  reg  [POINTER_WIDTH-1:0] region_base;
  reg  [POINTER_WIDTH-1:0] region_mask;
  reg  [  INDEX_WIDTH-1:0] window_n;
  wire [              4:0] deque_index;
  wire [POINTER_WIDTH-1:0] stored_head;
  wire [POINTER_WIDTH-1:0] stored_tail;

  // RAM addresses, all prepared a clock ahead
  reg                      read_enable_reg;
  reg  [   ADDR_WIDTH-1:0] ram_address_reg;
  reg  [   ADDR_WIDTH-1:0] tail_address_reg;
  reg  [   ADDR_WIDTH-1:0] back_address_reg;
  reg  [   ADDR_WIDTH-1:0] next_back_address_reg;
  reg  [   ADDR_WIDTH-1:0] head_address_reg;
  reg  [   ADDR_WIDTH-1:0] next_head_address_reg;
  wire                     write_enable;
  wire                     ram_enable;
  wire [  ENTRY_WIDTH-1:0] read_data;
  wire [     TE_WIDTH-1:0] entry_value;
  wire [     TE_WIDTH-1:0] front_value;
  wire [  INDEX_WIDTH-1:0] front_index;
  wire [  INDEX_WIDTH-1:0] front_age;

  integer deque;

  // Place a pointer in the region of the selected deque
  function automatic [ADDR_WIDTH-1:0] place;
    input [POINTER_WIDTH-1:0] pointer;
    begin
      place = {minimum_reg, region_base | (pointer & region_mask)};
    end
  endfunction

  // Give deque n a power-of-two region of at least n + 2 entries, one
  // table per kind
  always @(*) begin
    case (select_reg)
      4'd0: {region_base, region_mask, window_n} = {11'd0, 11'd3, 12'd1};
      4'd1: {region_base, region_mask, window_n} = {11'd4, 11'd3, 12'd2};
      4'd2: {region_base, region_mask, window_n} = {11'd8, 11'd7, 12'd5};
      4'd3: {region_base, region_mask, window_n} = {11'd16, 11'd15, 12'd10};
      4'd4: {region_base, region_mask, window_n} = {11'd32, 11'd31, 12'd20};
      4'd5: {region_base, region_mask, window_n} = {11'd64, 11'd63, 12'd50};
      4'd6: {region_base, region_mask, window_n} = {11'd128, 11'd127, 12'd100};
      4'd7: {region_base, region_mask, window_n} = {11'd256, 11'd255, 12'd200};
      4'd8: {region_base, region_mask, window_n} = {11'd512, 11'd511, 12'd500};
      default: {region_base, region_mask, window_n} = {11'd1024, 11'd1023, 12'd1000};
    endcase
  end

  assign deque_index = {select_reg, minimum_reg};
  assign stored_head = heads_reg[deque_index];
  assign stored_tail = tails_reg[deque_index];
  assign write_enable = (state_reg == STATE_PUSH);
  assign entry_value = entry_reg[TE_WIDTH-1:0];
  assign front_value = front_entry_reg[TE_WIDTH-1:0];
  assign front_index = front_entry_reg[ENTRY_WIDTH-1:TE_WIDTH];
  assign front_age = index_reg - front_index;

  // Share the one port. The address register also takes the push address
  // a clock ahead, so that a register drives the macro pins.
  assign ram_enable = read_enable_reg || write_enable;

  // The write data has its own copy, loaded a clock later so that it is
  // never merged with the compare operands, because it fans out to every macro
  hl_ram_1p #(
      .DEPTH(`HL_WND_DEQUE_DEPTH),
      .WIDTH(ENTRY_WIDTH)
  ) u_ram (
      .clk    (clk),
      .enable (ram_enable),
      .write  (write_enable),
      .addr   (ram_address_reg),
      .wr_data(write_data_reg),
      .rd_data(read_data)
  );

  // Pop from the back while the back entry is no better than the new
  // value, push it, then drop the front if it left the window. A read
  // returns in the next state and is compared in the one after. The port
  // cannot read while the push writes, so the front entry is read in each
  // compare clock and held from the push until the expiry test.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg <= STATE_IDLE;
      done_reg <= 1'b0;
      read_enable_reg <= 1'b0;
      for (deque = 0; deque < DEQUES; deque = deque + 1) begin
        heads_reg[deque] <= {POINTER_WIDTH{1'b0}};
        tails_reg[deque] <= {POINTER_WIDTH{1'b0}};
      end
    end else begin
      done_reg <= 1'b0;
      read_enable_reg <= (state_reg == STATE_LOAD) || (state_reg == STATE_READ) ||
                         (state_reg == STATE_COMPARE) || (state_reg == STATE_FRONT);
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg <= STATE_LOAD;
          end
        end
        STATE_LOAD: begin
          state_reg <= STATE_BACK;
        end
        STATE_BACK: begin
          state_reg <= (size_reg != 0) ? STATE_READ : STATE_PUSH;
        end
        STATE_READ: begin
          state_reg <= STATE_COMPARE;
        end
        STATE_COMPARE: begin
          state_reg <= STATE_DECIDE;
        end
        STATE_DECIDE: begin
          state_reg <= (pop_reg && size_reg != ONE) ? STATE_READ : STATE_PUSH;
        end
        STATE_PUSH: begin
          state_reg <= STATE_FRONT_READ;
        end
        STATE_FRONT_READ: begin
          state_reg <= STATE_FRONT;
        end
        STATE_FRONT: begin
          state_reg <= STATE_EXPIRE;
        end
        STATE_EXPIRE: begin
          state_reg <= expired_reg ? STATE_REFILL_READ : STATE_SAVE;
        end
        STATE_REFILL_READ: begin
          state_reg <= STATE_REFILL;
        end
        STATE_REFILL: begin
          state_reg <= STATE_SAVE;
        end
        default: begin
          heads_reg[deque_index] <= head_reg;
          tails_reg[deque_index] <= tail_reg;
          done_reg <= 1'b1;
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // Take the request
  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && start) begin
      select_reg <= select;
      minimum_reg <= minimum;
      value_reg <= value;
      index_reg <= index;
    end
    if (state_reg == STATE_LOAD) begin
      write_data_reg <= {index_reg, value_reg};
    end
  end

  // Move the pointers and their addresses
  always @(posedge clk) begin
    case (state_reg)
      STATE_LOAD: begin
        head_reg <= stored_head;
        tail_reg <= stored_tail;
        size_reg <= stored_tail - stored_head;
        ram_address_reg <= place(stored_tail - ONE);
        tail_address_reg <= place(stored_tail);
        back_address_reg <= place(stored_tail - ONE);
        next_back_address_reg <= place(stored_tail - TWO);
        head_address_reg <= place(stored_head);
        next_head_address_reg <= place(stored_head + ONE);
      end
      STATE_BACK: begin
        if (size_reg == 0) begin
          ram_address_reg <= tail_address_reg;
        end
      end
      STATE_READ: begin
        ram_address_reg <= head_address_reg;
      end
      STATE_COMPARE: begin
        ram_address_reg <= next_back_address_reg;
      end
      STATE_DECIDE: begin
        if (pop_reg) begin
          tail_reg <= tail_reg - ONE;
          size_reg <= size_reg - ONE;
          tail_address_reg <= back_address_reg;
          back_address_reg <= next_back_address_reg;
          next_back_address_reg <= place(tail_reg - THREE);
        end
        if (!pop_reg || size_reg == ONE) begin
          ram_address_reg <= pop_reg ? back_address_reg : tail_address_reg;
        end
      end
      STATE_PUSH: begin
        tail_reg <= tail_reg + ONE;
        size_reg <= size_reg + ONE;
      end
      STATE_FRONT: begin
        ram_address_reg <= next_head_address_reg;
      end
      STATE_EXPIRE: begin
        if (expired_reg) begin
          head_reg <= head_reg + ONE;
          size_reg <= size_reg - ONE;
        end
      end
      default: begin
      end
    endcase
  end

  // Register each entry read, then compare it
  always @(posedge clk) begin
    entry_reg <= read_data;
    pop_reg <= minimum_reg ? ($signed(entry_value) >= $signed(value_reg)) :
                             ($signed(entry_value) <= $signed(value_reg));
    if (state_reg == STATE_PUSH) begin
      fresh_reg <= (size_reg == 0);
      front_entry_reg <= entry_reg;
    end
    if (state_reg == STATE_FRONT) begin
      expired_reg <= !fresh_reg && (front_age > window_n);
      front_reg <= fresh_reg ? value_reg : front_value;
    end
    if (state_reg == STATE_EXPIRE && !expired_reg) begin
      extreme_reg <= front_reg;
    end
    if (state_reg == STATE_REFILL) begin
      extreme_reg <= entry_value;
    end
  end

  assign done = done_reg;
  assign extreme = extreme_reg;

endmodule
