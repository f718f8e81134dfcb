`include "kb_defs.vh"

module kb_wmem #(
    parameter ROWS       = `KB_ROWS,
    parameter LANES      = `KB_LANES,
    parameter SD_CREDITS = `KB_SD_CREDITS,
    parameter FT_CREDITS = `KB_FT_CREDITS,
    parameter ADDR_W     = `KB_SLOT_W + $clog2((ROWS + LANES - 1) / LANES)
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // rows from kb_rxsync
    input  wire                 row_valid,
    output wire                 row_ready,
    input  wire [     ROWS-1:0] row_data,
    input  wire [`KB_ROW_W-1:0] row_index,
    input  wire                 row_block0,

    // retirement reads from kb_out
    input  wire                  ret_valid,
    input  wire [`KB_SLOT_W-1:0] ret_slot,
    input  wire [ `KB_ROW_W-1:0] ret_row,
    output wire [      ROWS-1:0] ret_data,
    output wire [      ROWS-1:0] ret_flip,

    // guard strobes from kb_out, each LEAD cycles ahead of the read of its row
    input wire                  guard_valid,
    input wire [`KB_SLOT_W-1:0] guard_slot,
    input wire [ `KB_ROW_W-1:0] guard_row,

    // deltas from kb_syn
    input wire                  syn_valid,
    input wire [ `KB_ROW_W-1:0] syn_row,
    input wire [`KB_SLOT_W-1:0] syn_slot,
    input wire [ `KB_GEN_W-1:0] syn_gen,
    input wire [ `KB_SYN_W-1:0] syn_delta,
    input wire                  syn_last,

    // deltas from kb_supd
    input  wire [          LANES-1:0] sd_valid,
    input  wire [   LANES*ADDR_W-1:0] sd_addr,
    input  wire [LANES*`KB_GEN_W-1:0] sd_gen,
    input  wire [LANES*`KB_SYN_W-1:0] sd_delta,
    output wire [          LANES-1:0] sd_credit,

    // flip toggles from kb_supd
    input wire [`KB_BLOCK_SLOTS*4-1:0] ft_valid,
    input wire [`KB_BLOCK_SLOTS*4*`KB_ROW_W-1:0] ft_row,
    input wire [`KB_BLOCK_SLOTS*4*`KB_ROW_W-1:0] ft_col,
    input wire [`KB_BLOCK_SLOTS*4*`KB_GEN_W-1:0] ft_gen,
    output wire [`KB_BLOCK_SLOTS*4-1:0] ft_credit,

    // issue reads from kb_sched
    input  wire [          LANES-1:0] rd_valid,
    input  wire [   LANES*ADDR_W-1:0] rd_addr,
    output wire [LANES*`KB_SYN_W-1:0] rd_data,

    // write reports to kb_sched
    output wire [       LANES-1:0] wr_valid,
    output wire [LANES*ADDR_W-1:0] wr_addr,
    output wire [       LANES-1:0] wr_nonzero,

    // window state
    output wire [              `KB_EPOCH_W-1:0] win_epoch,
    output wire [`KB_SET_SLOTS * `KB_GEN_W-1:0] win_gen,
    output wire [            `KB_SET_SLOTS-1:0] win_active,
    output wire [               `KB_SLOT_W-1:0] win_forming,
    output wire [               `KB_SLOT_W-1:0] win_oldest,
    output wire [               `KB_SLOT_W-1:0] win_retire_slot,
    output wire [                  `KB_ROW_W:0] win_retire_ng,
    output wire                                 win_leave,
    output wire                                 win_leave_next,
    output wire                                 win_clearing
);

  localparam BLOCK_SLOTS = `KB_BLOCK_SLOTS;
  localparam SET_SLOTS = `KB_SET_SLOTS;
  localparam FLIP_BANKS = BLOCK_SLOTS * 4;
  localparam SLOT_W = `KB_SLOT_W;
  localparam ROW_W = `KB_ROW_W;
  localparam COUNT_W = `KB_ROW_W + 1;
  localparam DATA_DEPTH = (ROWS + 1) / 2;
  localparam DATA_ADDR_W = (DATA_DEPTH > 1) ? $clog2(DATA_DEPTH) : 1;
  localparam BANK_ADDR_W = $clog2((ROWS + 3) / 4);
  localparam FLIP_BANK_W = $clog2(FLIP_BANKS);
  localparam SYN_W = `KB_SYN_W;
  localparam GEN_W = `KB_GEN_W;
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam Q_W = ADDR_W - SLOT_W;
  localparam CLEARS = SET_SLOTS << Q_W;
  localparam integer ROWS_VALUE = ROWS;
  localparam [COUNT_W-1:0] ROWS_COUNT = ROWS_VALUE[COUNT_W-1:0];

  wire                              row_move;
  wire [                SLOT_W-1:0] row_slot;
  wire [               COUNT_W-1:0] forming_rows;
  wire                              clear_row_valid;
  wire [                SLOT_W-1:0] clear_row_slot;
  wire [                       1:0] clear_row_phase;
  wire [           BANK_ADDR_W-1:0] clear_row_addr;
  wire [                ADDR_W-1:0] clear_addr;
  wire [             SET_SLOTS-1:0] win_window;
  wire [                 LANES-1:0] bank_leave;
  wire                              activate = (|bank_leave) && !flush;

  // accounting seen by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  // read only by kb_wmem_chk; the low bits of ft_row repeat the flip bank number, and
  // the high bits of syn_row are zero below full size
  wire [               2*LANES-1:0] delta_written;
  wire [               3*LANES-1:0] delta_dropped;
  wire [                 LANES-1:0] bank_idle;
  wire [            FLIP_BANKS-1:0] toggle_write;
  wire [FLIP_BANKS*BANK_ADDR_W-1:0] toggle_addr;
  wire [          2*FLIP_BANKS-1:0] toggle_written;
  wire [          2*FLIP_BANKS-1:0] toggle_stale;
  wire [          2*FLIP_BANKS-1:0] toggle_flushed;
  wire [      FLIP_BANKS*ROW_W-1:0] toggle_row_unused = ft_row;
  wire [                 ROW_W-1:0] syn_row_unused = syn_row;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_wmem_ctrl #(
      .ROWS(ROWS),
      .ADDR_W(ADDR_W),
      .CLEARS(CLEARS),
      .FLIP_ADDR_W(BANK_ADDR_W)
  ) u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .row_valid      (row_valid),
      .row_ready      (row_ready),
      .row_index      (row_index),
      .row_block0     (row_block0),
      .row_move       (row_move),
      .row_slot       (row_slot),
      .forming_rows   (forming_rows),
      .ret_valid      (ret_valid),
      .ret_slot       (ret_slot),
      .ret_row        (ret_row),
      .guard_valid    (guard_valid),
      .guard_slot     (guard_slot),
      .guard_row      (guard_row),
      .clear_row_valid(clear_row_valid),
      .clear_row_slot (clear_row_slot),
      .clear_row_phase(clear_row_phase),
      .clear_row_addr (clear_row_addr),
      .activate       (activate),
      .clear_addr     (clear_addr),
      .win_epoch      (win_epoch),
      .win_gen        (win_gen),
      .win_active     (win_active),
      .win_window     (win_window),
      .win_forming    (win_forming),
      .win_oldest     (win_oldest),
      .win_retire_slot(win_retire_slot),
      .win_retire_ng  (win_retire_ng),
      .win_clearing   (win_clearing)
  );

  assign win_leave = activate;

  // The delta of the last row is on its way into a lane bank, which raises
  // its leave in the next cycle unless a flush comes then.
  assign win_leave_next = syn_valid && syn_last && !win_clearing && !flush && (syn_slot == win_forming)
      && (syn_gen == win_gen[syn_slot*GEN_W+:GEN_W]);

  // data plane, one single-port RAM per block slot and row parity
  wire [BLOCK_SLOTS*2*ROWS-1:0] data_rows;

  genvar block_slot;
  genvar parity;
  generate
    for (block_slot = 0; block_slot < BLOCK_SLOTS; block_slot = block_slot + 1) begin : g_data
      for (parity = 0; parity < 2; parity = parity + 1) begin : g_parity
        wire write = row_move && (row_slot == block_slot) && (row_index[0] == parity);
        wire read = ret_valid && (ret_slot == block_slot) && (ret_row[0] == parity);

        kb_ram_1p #(
            .WIDTH (ROWS),
            .DEPTH (DATA_DEPTH),
            .ADDR_W(DATA_ADDR_W)
        ) u_ram (
            .clk  (clk),
            .en   (write || read),
            .we   (write),
            .addr (write ? row_index[1+:DATA_ADDR_W] : ret_row[1+:DATA_ADDR_W]),
            .wdata(row_data),
            .rdata(data_rows[(2*block_slot+parity)*ROWS+:ROWS])
        );
      end
    end
  endgenerate

  // flip plane, one bank per block slot and row modulo 4
  wire [FLIP_BANKS*ROWS-1:0] flip_rows;
  wire [   FLIP_BANK_W-1:0] ret_bank = {ret_slot, ret_row[1:0]};
  wire [   FLIP_BANK_W-1:0] clear_bank = {clear_row_slot, clear_row_phase};

  genvar bank;
  generate
    for (bank = 0; bank < FLIP_BANKS; bank = bank + 1) begin : g_flip
      localparam integer BANK_SLOT_VALUE = bank / 4;
      localparam [SLOT_W-1:0] BANK_SLOT = BANK_SLOT_VALUE[SLOT_W-1:0];

      kb_wmem_flipbank #(
          .ROWS       (ROWS),
          .FT_CREDITS (FT_CREDITS),
          .BANK_ADDR_W(BANK_ADDR_W),
          .PHASE      (bank % 4)
      ) u_bank (
          .clk           (clk),
          .rst_n         (rst_n),
          .flush         (flush),
          .clearing      (win_clearing),
          .owner_gen     (win_gen[BANK_SLOT*GEN_W+:GEN_W]),
          .owner_rows    ((win_forming == BANK_SLOT) ? forming_rows : ROWS_COUNT),
          .ft_valid      (ft_valid[bank]),
          .ft_addr       (ft_row[bank*ROW_W+2+:BANK_ADDR_W]),
          .ft_col        (ft_col[bank*ROW_W+:ROW_W]),
          .ft_gen        (ft_gen[bank*GEN_W+:GEN_W]),
          .ft_credit     (ft_credit[bank]),
          .ret_valid     (ret_valid && (ret_bank == bank)),
          .ret_addr      (ret_row[2+:BANK_ADDR_W]),
          .ret_flip      (flip_rows[bank*ROWS+:ROWS]),
          .clear_valid   (clear_row_valid && (clear_bank == bank)),
          .clear_addr    (clear_row_addr),
          .toggle_write  (toggle_write[bank]),
          .toggle_addr   (toggle_addr[bank*BANK_ADDR_W+:BANK_ADDR_W]),
          .toggle_written(toggle_written[2*bank+:2]),
          .toggle_stale  (toggle_stale[2*bank+:2]),
          .toggle_flushed(toggle_flushed[2*bank+:2])
      );
    end
  endgenerate

  // retirement output
  reg                   ret_pending_reg;
  reg [       SLOT_W:0] ret_data_bank_reg;
  reg [FLIP_BANK_W-1:0] ret_bank_reg;
  reg [       ROWS-1:0] ret_data_reg;
  reg [       ROWS-1:0] ret_flip_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ret_pending_reg <= 1'b0;
    end else begin
      ret_pending_reg <= ret_valid;
    end
  end

  always @(posedge clk) begin
    if (ret_valid) begin
      ret_data_bank_reg <= {ret_slot, ret_row[0]};
      ret_bank_reg <= ret_bank;
    end
    if (ret_pending_reg) begin
      ret_data_reg <= data_rows[ret_data_bank_reg*ROWS+:ROWS];
      ret_flip_reg <= flip_rows[ret_bank_reg*ROWS+:ROWS];
    end
  end

  assign ret_data = ret_data_reg;
  assign ret_flip = ret_flip_reg;

  // syndrome store, one bank per lane
  wire [LANE_W-1:0] syn_lane = syn_row[LANE_W-1:0];
  wire [ADDR_W-1:0] syn_addr = {syn_slot, syn_row[LANE_W+:Q_W]};

  genvar lane_bank;
  generate
    for (lane_bank = 0; lane_bank < LANES; lane_bank = lane_bank + 1) begin : g_lane
      kb_wmem_synbank #(
          .ADDR_W    (ADDR_W),
          .Q_W       (Q_W),
          .SD_CREDITS(SD_CREDITS)
      ) u_bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (flush),
          .clearing     (win_clearing),
          .clear_addr   (clear_addr),
          .win_epoch    (win_epoch),
          .win_gen      (win_gen),
          .win_window   (win_window),
          .win_forming  (win_forming),
          .win_leave    (activate),
          .syn_valid    (syn_valid && (syn_lane == lane_bank)),
          .syn_addr     (syn_addr),
          .syn_gen      (syn_gen),
          .syn_delta    (syn_delta),
          .syn_last     (syn_last),
          .sd_valid     (sd_valid[lane_bank]),
          .sd_addr      (sd_addr[lane_bank*ADDR_W+:ADDR_W]),
          .sd_gen       (sd_gen[lane_bank*GEN_W+:GEN_W]),
          .sd_delta     (sd_delta[lane_bank*SYN_W+:SYN_W]),
          .sd_credit    (sd_credit[lane_bank]),
          .rd_valid     (rd_valid[lane_bank]),
          .rd_addr      (rd_addr[lane_bank*ADDR_W+:ADDR_W]),
          .rd_data      (rd_data[lane_bank*SYN_W+:SYN_W]),
          .wr_valid     (wr_valid[lane_bank]),
          .wr_addr      (wr_addr[lane_bank*ADDR_W+:ADDR_W]),
          .wr_nonzero   (wr_nonzero[lane_bank]),
          .leave        (bank_leave[lane_bank]),
          .delta_written(delta_written[2*lane_bank+:2]),
          .delta_dropped(delta_dropped[3*lane_bank+:3]),
          .idle         (bank_idle[lane_bank])
      );
    end
  endgenerate

endmodule
