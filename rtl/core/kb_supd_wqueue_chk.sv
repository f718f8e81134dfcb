// Ring invariants of a write queue
module kb_supd_wqueue_chk #(
    parameter WIDTH   = 44,
    parameter DEPTH   = 4,
    parameter PTR_W   = 2,
    parameter SOURCES = 8,
    parameter KEY_W   = 8,
    parameter RANK_W  = 4
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire [DEPTH-1:0] entry_valid_reg,
    input wire [PTR_W-1:0] write_ptr_reg,
    input wire [PTR_W-1:0] read_ptr_reg,
    input wire [PTR_W:0] valid_count,
    input wire [RANK_W-1:0] push_count,

    input wire [SOURCES-1:0] push_valid,
    input wire [SOURCES*WIDTH-1:0] push_data,
    input wire [DEPTH*WIDTH-1:0] entry_data_reg,
    input wire [KEY_W-1:0] probe_key,
    input wire probe_hit
);

  wire [PTR_W-1:0] filled = write_ptr_reg - read_ptr_reg;
  wire full = &entry_valid_reg;

  // pushes never pass the free entries, whatever leaves in the same cycle
  a_no_overflow :
  assert property (@(posedge clk) !rst_n
      || {{(32 - PTR_W - 1) {1'b0}}, valid_count} + {{(32 - RANK_W) {1'b0}}, push_count} <= DEPTH);

  a_full_pointers :
  assert property (@(posedge clk) !rst_n || (!full || write_ptr_reg == read_ptr_reg));

  // the valid entries run from the read pointer up to the write pointer
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [PTR_W-1:0] INDEX = entry;
      wire [PTR_W-1:0] offset = INDEX - read_ptr_reg;

      a_contiguous :
      assert property (@(posedge clk) !rst_n || full
          || entry_valid_reg[entry] == (offset < filled));
    end
  endgenerate

  // without overflow the entries follow the pushes and the head that leaves
  localparam SUM_W = RANK_W + 1;
  localparam [SUM_W-1:0] DEPTH_COUNT = DEPTH;

  wire [SUM_W-1:0] count = {{(SUM_W - PTR_W - 1) {1'b0}}, valid_count};
  wire [SUM_W-1:0] next_count = count + {1'b0, push_count}
      - {{(SUM_W - 1) {1'b0}}, entry_valid_reg[read_ptr_reg]};
  reg tracked_reg;
  reg [SUM_W-1:0] next_count_reg;

  always @(posedge clk) begin
    tracked_reg <= rst_n && !clear && count + {1'b0, push_count} <= DEPTH_COUNT;
    next_count_reg <= next_count;
  end

  a_count_tracked :
  assert property (@(posedge clk) !rst_n || (!tracked_reg || count == next_count_reg));

  // An entry takes data only from a source whose valid is high, so the data of an idle source
  // never reaches a queue. The entries are written also in a reset or clear cycle.
  reg [DEPTH-1:0] stored;
  reg [DEPTH*WIDTH-1:0] stored_data;

  always @(*) begin : stored_logic
    integer slot;
    integer source;
    reg [RANK_W-1:0] place;
    reg [PTR_W-1:0] offset;
    stored = {DEPTH{1'b0}};
    stored_data = {(DEPTH * WIDTH) {1'b0}};
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      offset = slot[PTR_W-1:0] - write_ptr_reg;
      place  = {RANK_W{1'b0}};
      for (source = 0; source < SOURCES; source = source + 1) begin
        if (push_valid[source] && place == {{(RANK_W - PTR_W) {1'b0}}, offset}) begin
          stored[slot] = 1'b1;
          stored_data[slot*WIDTH+:WIDTH] = push_data[source*WIDTH+:WIDTH];
        end
        place = place + {{(RANK_W - 1) {1'b0}}, push_valid[source]};
      end
    end
  end

  reg [DEPTH-1:0] stored_reg;
  reg [DEPTH*WIDTH-1:0] stored_data_reg;
  reg [DEPTH*WIDTH-1:0] kept_data_reg;
  // The first cycle has no cycle before it to compare with. The flag starts from its initial
  // value rather than the reset, because entries are written in reset cycles too.
  /* verilator lint_off PROCASSINIT */
  reg written_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    written_reg <= 1'b1;
    stored_reg <= stored;
    stored_data_reg <= stored_data;
    kept_data_reg <= entry_data_reg;
  end

  reg data_followed;

  always @(*) begin : data_check
    integer slot;
    data_followed = 1'b1;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (entry_data_reg[slot*WIDTH+:WIDTH] != (stored_reg[slot] ? stored_data_reg[slot*WIDTH+:WIDTH]
          : kept_data_reg[slot*WIDTH+:WIDTH])) begin
        data_followed = 1'b0;
      end
    end
  end

  a_valid_data_only :
  assert property (@(posedge clk) !written_reg || data_followed);

  // the key match reads valid entries only
  reg matched;

  always @(*) begin : match_check
    integer slot;
    matched = 1'b0;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (entry_valid_reg[slot] && entry_data_reg[slot*WIDTH+:KEY_W] == probe_key) begin
        matched = 1'b1;
      end
    end
  end

  a_probe_valid_only :
  assert property (@(posedge clk) probe_hit == matched);

endmodule

bind kb_supd_wqueue kb_supd_wqueue_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .PTR_W  (PTR_W),
    .SOURCES(SOURCES),
    .KEY_W  (KEY_W),
    .RANK_W (RANK_W)
) u_kb_supd_wqueue_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .entry_valid_reg(entry_valid_reg),
    .write_ptr_reg  (write_ptr_reg),
    .read_ptr_reg   (read_ptr_reg),
    .valid_count    (valid_count),
    .push_count     (push_count),
    .push_valid     (push_valid),
    .push_data      (push_data),
    .entry_data_reg (entry_data_reg),
    .probe_key      (probe_key),
    .probe_hit      (probe_hit)
);

// Count and credit invariants of a bank of kb_supd
/* verilator lint_off DECLFILENAME */
module kb_supd_bank_chk #(
    parameter WIDTH    = 44,
    parameter SOURCES  = 8,
    parameter BANK_W   = 4,
    parameter DEPTH    = 4,
    parameter DEPTH_W  = 2,
    parameter CREDITS  = 6,
    parameter CREDIT_W = 3,
    parameter KEY_W    = 8,
    parameter PROBE    = 1
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire [        BANK_W-1:0] bank,
    input wire [ SOURCES*WIDTH-1:0] src_data,
    input wire [         KEY_W-1:0] probe_key,
    input wire                      probe_hit,
    input wire                      pending,
    input wire [       SOURCES-1:0] src_held,
    input wire [SOURCES*BANK_W-1:0] src_bank,
    input wire [       SOURCES-1:0] push,
    input wire [         DEPTH_W:0] used,
    input wire                      out_valid,
    input wire [      CREDIT_W-1:0] credit_reg,
    input wire [CREDIT_W+DEPTH_W:0] total,
    input wire [         DEPTH_W:0] room
);

  localparam COUNT_W = CREDIT_W + DEPTH_W + 2;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH;
  localparam [COUNT_W-1:0] CREDIT_COUNT = CREDITS;

  wire [COUNT_W-1:0] held = {1'b0, total};
  wire [COUNT_W-1:0] credit = {{(COUNT_W - CREDIT_W) {1'b0}}, credit_reg};
  wire [COUNT_W-1:0] queued = {{(COUNT_W - DEPTH_W - 1) {1'b0}}, used};

  // writes of the apply stage held for this bank, and those pushed into its queue
  reg  [COUNT_W-1:0] staged;
  reg  [COUNT_W-1:0] pushed;

  always @(*) begin : counts
    integer source;
    staged = {COUNT_W{1'b0}};
    pushed = {COUNT_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      staged = staged + {{(COUNT_W - 1) {1'b0}},
          src_held[source] && src_bank[source*BANK_W+:BANK_W] == bank};
      pushed = pushed + {{(COUNT_W - 1) {1'b0}}, push[source]};
    end
  end

  reg               live_reg;
  reg [COUNT_W-1:0] room_reg;
  reg [COUNT_W-1:0] expect_reg;

  always @(posedge clk) begin
    live_reg   <= rst_n && !flush;
    room_reg   <= {{(COUNT_W - DEPTH_W - 1) {1'b0}}, room};
    expect_reg <= queued + pushed - {{(COUNT_W - 1) {1'b0}}, out_valid};
  end

  // the apply stage holds for the bank no more than the room it gave in the cycle before, and
  // nothing after a reset or a flush
  a_bank_room_kept :
  assert property (@(posedge clk) !rst_n || (live_reg ? staged <= room_reg : staged == 0));

  // the writes held never pass the queue or the credits
  a_bank_depth :
  assert property (@(posedge clk) !rst_n || held <= DEPTH_COUNT);

  a_bank_credited :
  assert property (@(posedge clk) !rst_n || held <= credit);

  a_bank_credit_range :
  assert property (@(posedge clk) !rst_n || credit <= CREDIT_COUNT);

  // every write of the apply stage enters the queue unless a flush drops it
  a_bank_pushed :
  assert property (@(posedge clk) !rst_n || flush || pushed == staged);

  // one for one: the queue gains the writes pushed and loses the head that leaves, and holds
  // nothing after a reset or a flush
  a_bank_one_for_one :
  assert property (@(posedge clk) !rst_n || !live_reg || queued == expect_reg);

  a_bank_emptied :
  assert property (@(posedge clk) !rst_n || live_reg || used == {(DEPTH_W + 1) {1'b0}});

  // the probe reads the writes of the apply stage only where they are pushed
  reg staged_match;

  always @(*) begin : staged_check
    integer source;
    staged_match = 1'b0;
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (push[source] && src_data[source*WIDTH+:KEY_W] == probe_key) begin
        staged_match = 1'b1;
      end
    end
  end

  a_pending_valid_only :
  assert property (@(posedge clk) pending == ((PROBE != 0) && (probe_hit || staged_match)));

endmodule

bind kb_supd_bank kb_supd_bank_chk #(
    .WIDTH   (WIDTH),
    .SOURCES (SOURCES),
    .BANK_W  (BANK_W),
    .DEPTH   (DEPTH),
    .DEPTH_W (DEPTH_W),
    .CREDITS (CREDITS),
    .CREDIT_W(CREDIT_W),
    .KEY_W   (KEY_W),
    .PROBE   (PROBE)
) u_kb_supd_bank_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .bank      (bank),
    .src_data  (src_data),
    .probe_key (probe_key),
    .probe_hit (probe_hit),
    .pending   (pending),
    .src_held  (src_held),
    .src_bank  (src_bank),
    .push      (push),
    .used      (used),
    .out_valid (out_valid),
    .credit_reg(credit_reg),
    .total     (total),
    .room      (room)
);
