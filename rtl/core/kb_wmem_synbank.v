`include "kb_defs.vh"

module kb_wmem_synbank #(
    parameter ADDR_W     = 8,
    parameter Q_W        = 5,
    parameter SD_CREDITS = `KB_SD_CREDITS
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // window state
    input wire                                 clearing,
    input wire [                   ADDR_W-1:0] clear_addr,
    input wire [              `KB_EPOCH_W-1:0] win_epoch,
    input wire [`KB_SET_SLOTS * `KB_GEN_W-1:0] win_gen,
    input wire [            `KB_SET_SLOTS-1:0] win_window,
    input wire [               `KB_SLOT_W-1:0] win_forming,
    input wire                                 win_leave,

    // kb_syn delta for this bank
    input wire                 syn_valid,
    input wire [   ADDR_W-1:0] syn_addr,
    input wire [`KB_GEN_W-1:0] syn_gen,
    input wire [`KB_SYN_W-1:0] syn_delta,
    input wire                 syn_last,

    // kb_supd delta
    input  wire                 sd_valid,
    input  wire [   ADDR_W-1:0] sd_addr,
    input  wire [`KB_GEN_W-1:0] sd_gen,
    input  wire [`KB_SYN_W-1:0] sd_delta,
    output wire                 sd_credit,

    // issue read
    input  wire                 rd_valid,
    input  wire [   ADDR_W-1:0] rd_addr,
    output wire [`KB_SYN_W-1:0] rd_data,

    // write report
    output wire              wr_valid,
    output wire [ADDR_W-1:0] wr_addr,
    output wire              wr_nonzero,

    // last row of the forming block is being written
    output wire leave,

    // delta accounting for the checker
    output wire [1:0] delta_written,
    output wire [2:0] delta_dropped,
    output wire       idle
);

  localparam SLOTS = `KB_SET_SLOTS;
  localparam SLOT_W = `KB_SLOT_W;
  localparam SYN_W = `KB_SYN_W;
  localparam GEN_W = `KB_GEN_W;
  localparam EPOCH_W = `KB_EPOCH_W;
  localparam ENTRY_W = SYN_W + GEN_W + EPOCH_W;
  localparam DEPTH = SLOTS << Q_W;
  localparam QUEUE_ENTRY_W = SYN_W + ADDR_W + GEN_W;

  // store entry fields
  localparam SYN_LSB = 0;
  localparam GEN_LSB = SYN_W;
  localparam EPOCH_LSB = SYN_W + GEN_W;

  // queue entry fields
  localparam QUEUE_DELTA_LSB = 0;
  localparam QUEUE_ADDR_LSB = SYN_W;
  localparam QUEUE_GEN_LSB = SYN_W + ADDR_W;

  function automatic [SLOT_W-1:0] slot_inc;
    input [SLOT_W-1:0] slot;
    begin
      slot_inc = (slot == SLOTS - 1) ? {SLOT_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  function automatic [GEN_W-1:0] slot_gen;
    input [SLOT_W-1:0] slot;
    input [SLOTS*GEN_W-1:0] gens;
    begin
      slot_gen = gens[slot*GEN_W+:GEN_W];
    end
  endfunction

  // kb_supd delta queue
  wire head_valid;
  wire [QUEUE_ENTRY_W-1:0] head_entry;
  wire head_drop;
  wire [SD_CREDITS-1:0] entry_valid;
  wire [SD_CREDITS-1:0] entry_live;
  wire [SD_CREDITS*QUEUE_ENTRY_W-1:0] entry_data;

  wire [ADDR_W-1:0] head_addr = head_entry[QUEUE_ADDR_LSB+:ADDR_W];
  wire [GEN_W-1:0] head_gen = head_entry[QUEUE_GEN_LSB+:GEN_W];
  wire [SYN_W-1:0] head_delta = head_entry[QUEUE_DELTA_LSB+:SYN_W];

  // select: kb_syn first, a kb_supd delta to the same entry rides along
  wire syn_take = syn_valid && !clearing && !flush;
  wire merge = syn_take && head_valid && (head_addr == syn_addr) && (head_gen == syn_gen);
  wire head_take = head_valid && !syn_take;
  wire select_valid = syn_take || head_take;
  wire [ADDR_W-1:0] select_addr = syn_take ? syn_addr : head_addr;
  wire [GEN_W-1:0] select_gen = syn_take ? syn_gen : head_gen;
  wire [SYN_W-1:0] select_delta =
      syn_take ? (syn_delta ^ (merge ? head_delta : {SYN_W{1'b0}})) : head_delta;
  wire [1:0] select_count = merge ? 2'd2 : 2'd1;
  wire select_leave = syn_take && syn_last && (syn_addr[ADDR_W-1:Q_W] == win_forming) && (syn_gen == slot_gen(
      syn_addr[ADDR_W-1:Q_W], win_gen
  ));

  kb_credit_queue #(
      .WIDTH(QUEUE_ENTRY_W),
      .DEPTH(SD_CREDITS)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .kill       (flush || clearing),
      .push       (sd_valid),
      .push_data  ({sd_gen, sd_addr, sd_delta}),
      .head_valid (head_valid),
      .head_data  (head_entry),
      .pop        (merge || head_take),
      .drop       (head_drop),
      .credit     (sd_credit),
      .entry_valid(entry_valid),
      .entry_live (entry_live),
      .entry_data (entry_data)
  );

  // modify and write
  reg modify_valid_reg;
  reg [ADDR_W-1:0] modify_addr_reg;
  reg [GEN_W-1:0] modify_gen_reg;
  reg [SYN_W-1:0] modify_delta_reg;
  reg [1:0] modify_count_reg;
  reg modify_leave_reg;
  reg written_valid_reg;
  reg [ADDR_W-1:0] written_addr_reg;
  reg [ENTRY_W-1:0] written_entry_reg;

  wire [ENTRY_W-1:0] lookup_entry;
  wire [ENTRY_W-1:0] issue_entry;

  // a write to the slot that leaves in this cycle would carry a dead generation
  wire [SLOT_W-1:0] modify_slot = modify_addr_reg[ADDR_W-1:Q_W];
  wire [GEN_W-1:0] modify_slot_gen = slot_gen(modify_slot, win_gen);
  wire modify_leaving = win_leave && (modify_slot == slot_inc(win_forming));
  wire modify_pass = modify_valid_reg && (modify_gen_reg == modify_slot_gen) && win_window[modify_slot] && !modify_leaving && !clearing && !flush;
  wire modify_forward = written_valid_reg && (written_addr_reg == modify_addr_reg);
  wire [ENTRY_W-1:0] modify_old = modify_forward ? written_entry_reg : lookup_entry;
  wire modify_old_current = (modify_old[EPOCH_LSB+:EPOCH_W] == win_epoch) && (modify_old[GEN_LSB+:GEN_W] == modify_slot_gen);
  wire [   SYN_W-1:0] modify_syndrome = (modify_old_current ? modify_old[SYN_LSB+:SYN_W] : {SYN_W{1'b0}}) ^ modify_delta_reg;
  wire [ENTRY_W-1:0] modify_entry = {win_epoch, modify_slot_gen, modify_syndrome};
  wire [ENTRY_W-1:0] clear_entry = {
    win_epoch, slot_gen(clear_addr[ADDR_W-1:Q_W], win_gen), {SYN_W{1'b0}}
  };

  wire write_enable = clearing || modify_pass;
  wire [ADDR_W-1:0] write_addr = clearing ? clear_addr : modify_addr_reg;
  wire [ENTRY_W-1:0] write_entry = clearing ? clear_entry : modify_entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      modify_valid_reg  <= 1'b0;
      modify_leave_reg  <= 1'b0;
      written_valid_reg <= 1'b0;
    end else begin
      modify_valid_reg  <= select_valid;
      modify_leave_reg  <= select_leave;
      written_valid_reg <= modify_pass;
    end
  end

  always @(posedge clk) begin
    if (select_valid) begin
      modify_addr_reg  <= select_addr;
      modify_gen_reg   <= select_gen;
      modify_delta_reg <= select_delta;
      modify_count_reg <= select_count;
    end
    if (modify_pass) begin
      written_addr_reg  <= modify_addr_reg;
      written_entry_reg <= modify_entry;
    end
  end

  // two copies: one for the read-modify-write, one for issue reads
  kb_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_update_ram (
      .clk  (clk),
      .wen  (write_enable),
      .waddr(write_addr),
      .wdata(write_entry),
      .ren  (select_valid),
      .raddr(select_addr),
      .rdata(lookup_entry)
  );

  kb_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_issue_ram (
      .clk  (clk),
      .wen  (write_enable),
      .waddr(write_addr),
      .wdata(write_entry),
      .ren  (rd_valid),
      .raddr(rd_addr),
      .rdata(issue_entry)
  );

  // issue read: add every accepted delta that the copy does not hold yet
  reg  [SYN_W-1:0] pending;
  wire [GEN_W-1:0] issue_slot_gen = slot_gen(rd_addr[ADDR_W-1:Q_W], win_gen);
  wire             issue_open = win_window[rd_addr[ADDR_W-1:Q_W]] && !clearing;

  always @(*) begin : pending_logic
    integer index;
    pending = {SYN_W{1'b0}};
    for (index = 0; index < SD_CREDITS; index = index + 1) begin
      if (entry_live[index] &&
          (entry_data[index*QUEUE_ENTRY_W+QUEUE_ADDR_LSB+:ADDR_W] == rd_addr) &&
          (entry_data[index*QUEUE_ENTRY_W+QUEUE_GEN_LSB+:GEN_W] == issue_slot_gen)) begin
        pending = pending ^ entry_data[index*QUEUE_ENTRY_W+QUEUE_DELTA_LSB+:SYN_W];
      end
    end
    if (sd_valid && (sd_addr == rd_addr) && (sd_gen == issue_slot_gen)) begin
      pending = pending ^ sd_delta;
    end
    if (syn_take && (syn_addr == rd_addr) && (syn_gen == issue_slot_gen)) begin
      pending = pending ^ syn_delta;
    end
    if (modify_valid_reg && (modify_addr_reg == rd_addr) && (modify_gen_reg == issue_slot_gen)) begin
      pending = pending ^ modify_delta_reg;
    end
    if (!issue_open) begin
      pending = {SYN_W{1'b0}};
    end
  end

  reg issue_valid_reg;
  reg [SLOT_W-1:0] issue_slot_reg;
  reg [SYN_W-1:0] issue_pending_reg;
  reg [SYN_W-1:0] issue_data_reg;

  wire [GEN_W-1:0] issue_entry_gen = win_gen[issue_slot_reg*GEN_W+:GEN_W];
  wire issue_current = (issue_entry[EPOCH_LSB+:EPOCH_W] == win_epoch) && (issue_entry[GEN_LSB+:GEN_W] == issue_entry_gen);
  wire [SYN_W-1:0] issue_value = (issue_current ? issue_entry[SYN_LSB+:SYN_W] : {SYN_W{1'b0}}) ^ issue_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
      issue_data_reg  <= {SYN_W{1'b0}};
    end else begin
      issue_valid_reg <= rd_valid;
      issue_data_reg  <= issue_valid_reg ? issue_value : {SYN_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      issue_slot_reg    <= rd_addr[ADDR_W-1:Q_W];
      issue_pending_reg <= pending;
    end
  end

  assign rd_data = issue_data_reg;
  assign wr_valid = written_valid_reg;
  assign wr_addr = written_addr_reg;
  assign wr_nonzero = |written_entry_reg[SYN_LSB+:SYN_W];
  assign leave = modify_leave_reg;

  assign delta_written = modify_pass ? modify_count_reg : 2'd0;
  assign delta_dropped = {1'b0, (modify_valid_reg && !modify_pass) ? modify_count_reg : 2'd0} +
      {2'd0, head_drop} + {2'd0, syn_valid && !syn_take};
  assign idle = !(|entry_valid) && !modify_valid_reg;

endmodule
