module kb_supd_results #(
    parameter LANES   = 16,
    parameter LANE_W  = 4,
    parameter WIDTH   = 44,
    parameter DEPTH   = 16,
    parameter READS   = 4,
    parameter POP_W   = 3,
    parameter COUNT_W = 5
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // the corrected results of one return cycle, one slot per lane
    input wire [      LANES-1:0] push_mask,
    input wire [LANES*WIDTH-1:0] push_data,

    // the next results of the head entry in lane order
    input  wire [       POP_W-1:0] pop,
    output reg  [       READS-1:0] head_valid,
    output reg  [READS*LANE_W-1:0] head_lane,
    output reg  [ READS*WIDTH-1:0] head_data,

    // every slot of the head entry, by lane
    output wire [LANES*WIDTH-1:0] head_slots,

    // entries held in the RAM, and entries written to it or read from it in this cycle
    output wire [COUNT_W-1:0] count,
    output wire               write,
    output wire               read,
    output wire               bypass,
    output wire               holding
);

  localparam ENTRY_W = LANES + LANES * WIDTH;
  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam SKID = 2;
  localparam SKID_W = 2;
  localparam LEFT_W = $clog2(LANES + 1);
  localparam integer LAST_VALUE = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_VALUE[PTR_W-1:0];

  // one entry per return cycle: slot mask and slots
  wire                    push = (|push_mask) && !clear;

  reg  [       PTR_W-1:0] write_ptr_reg;
  reg  [       PTR_W-1:0] read_ptr_reg;
  reg  [     COUNT_W-1:0] count_reg;
  reg                     reading_reg;
  reg  [      SKID_W-1:0] skid_count_reg;
  reg                     skid_head_reg;
  reg  [SKID*ENTRY_W-1:0] skid_data_reg;
  reg  [       LANES-1:0] taken_reg;
  wire [     ENTRY_W-1:0] read_data;

  // the skid entries and the read in flight decide the next read, never the judge's take, so
  // the judge stays off the macro address path
  wire [        SKID_W:0] skid_load = {1'b0, skid_count_reg} + {{SKID_W{1'b0}}, reading_reg};
  wire                    ram_empty = (count_reg == {COUNT_W{1'b0}});

  assign read   = !clear && !ram_empty && (skid_load < SKID);
  assign bypass = push && ram_empty && (skid_load < SKID);
  assign write  = push && !bypass;

  kb_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (DEPTH),
      .ADDR_W(PTR_W)
  ) u_ram (
      .clk  (clk),
      .wen  (write),
      .waddr(write_ptr_reg),
      .wdata({push_data, push_mask}),
      .ren  (read),
      .raddr(read_ptr_reg),
      .rdata(read_data)
  );

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      reading_reg   <= 1'b0;
    end else begin
      if (write) begin
        write_ptr_reg <= (write_ptr_reg == LAST) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
      end
      if (read) begin
        read_ptr_reg <= (read_ptr_reg == LAST) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
      end
      count_reg   <= count_reg + {{(COUNT_W - 1) {1'b0}}, write} - {{(COUNT_W - 1) {1'b0}}, read};
      reading_reg <= read;
    end
  end

  // head entry: the oldest skid entry, else the word the RAM returns in this cycle
  wire queued = (skid_count_reg != {SKID_W{1'b0}}) || reading_reg;
  wire [ENTRY_W-1:0] head_entry = (skid_count_reg != {SKID_W{1'b0}}) ?
      skid_data_reg[skid_head_reg*ENTRY_W+:ENTRY_W] : read_data;

  wire [LANES-1:0] left = queued ? (head_entry[LANES-1:0] & ~taken_reg) : {LANES{1'b0}};

  assign head_slots = head_entry[LANES+:LANES*WIDTH];

  // first READS results left in the head entry, and those taken by the pop
  reg [LANES*(POP_W+1)-1:0] rank;

  always @(*) begin : select
    integer lane;
    integer index;
    reg [POP_W:0] count_left;
    head_valid = {READS{1'b0}};
    head_lane  = {READS * LANE_W{1'b0}};
    head_data  = {READS * WIDTH{1'b0}};
    count_left = {(POP_W + 1) {1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      rank[lane*(POP_W+1)+:POP_W+1] = count_left;
      for (index = 0; index < READS; index = index + 1) begin
        if (left[lane] && (count_left == index[POP_W:0])) begin
          head_valid[index] = 1'b1;
          head_lane[index*LANE_W+:LANE_W] = lane[LANE_W-1:0];
          head_data[index*WIDTH+:WIDTH] = head_entry[LANES+lane*WIDTH+:WIDTH];
        end
      end
      count_left = count_left + {{POP_W{1'b0}}, left[lane]};
    end
  end

  reg [ LANES-1:0] moved;
  reg [LEFT_W-1:0] left_count;

  always @(*) begin : take
    integer lane;
    left_count = {LEFT_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      moved[lane] = left[lane] && (rank[lane*(POP_W+1)+:POP_W+1] < {1'b0, pop});
      left_count  = left_count + {{(LEFT_W - 1) {1'b0}}, left[lane]};
    end
  end

  // the lanes moved are those ranked below pop, so the entry is done when pop covers them all
  wire advance = queued && ({{POP_W{1'b0}}, left_count} <= {{LEFT_W{1'b0}}, pop});

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      taken_reg <= {LANES{1'b0}};
    end else if (advance) begin
      taken_reg <= {LANES{1'b0}};
    end else begin
      taken_reg <= taken_reg | moved;
    end
  end

  // Skid entries sit in fixed slots from skid_head_reg on: the word read in the last cycle goes
  // to the first free slot and a bypassed push to the one after it. The head leaving only moves
  // the pointer, so no skid data waits on the judgment.
  wire tail = skid_head_reg ^ skid_count_reg[0];
  wire after = tail ^ reading_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      skid_count_reg <= {SKID_W{1'b0}};
      skid_head_reg  <= 1'b0;
    end else begin
      skid_count_reg <= skid_count_reg + {{(SKID_W - 1) {1'b0}}, reading_reg} +
          {{(SKID_W - 1) {1'b0}}, bypass} - {{(SKID_W - 1) {1'b0}}, advance};
      skid_head_reg <= skid_head_reg ^ advance;
    end
  end

  always @(posedge clk) begin : skid_write
    integer slot;
    for (slot = 0; slot < SKID; slot = slot + 1) begin
      if (reading_reg && (tail == slot[0])) begin
        skid_data_reg[slot*ENTRY_W+:ENTRY_W] <= read_data;
      end else if (bypass && (after == slot[0])) begin
        skid_data_reg[slot*ENTRY_W+:ENTRY_W] <= {push_data, push_mask};
      end
    end
  end

  assign count   = count_reg;
  assign holding = queued;

endmodule
