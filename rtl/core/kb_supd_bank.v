`include "kb_defs.vh"

module kb_supd_bank #(
    parameter CARRIER    = 0,
    parameter CARRIERS   = `KB_CARRIERS,
    parameter LANES      = `KB_LANES,
    parameter Q_W        = 5,
    parameter FLIPS      = `KB_FLIPS,
    parameter SD_CREDITS = 4,
    parameter FT_CREDITS = 4,
    parameter VALIDATE   = 2,
    parameter CRED_W     = 3,
    parameter LIST       = 7
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // writes of the results applied in this cycle
    input wire [                   VALIDATE-1:0] applied,
    input wire [              VALIDATE*24*4-1:0] ft_mask,
    input wire [           VALIDATE*LANES*4-1:0] sd_mask,
    input wire [                 VALIDATE*2-1:0] cand_count,
    input wire [  VALIDATE*(`KB_SLOT_W+Q_W)-1:0] cand_own_addr,
    input wire [VALIDATE*3*(`KB_SLOT_W+Q_W)-1:0] cand_cross_addr,

    // reservations, oldest cycle first, and credits left
    output wire [                 LANES*LIST-1:0] sd_pending,
    output wire [LANES*LIST*(`KB_SLOT_W+Q_W)-1:0] sd_pending_addr,
    output wire [                       24*4-1:0] ft_taken,
    output wire [                    LANES*4-1:0] sd_taken,
    output wire [                  24*CRED_W-1:0] ft_credit_left,
    output wire [               LANES*CRED_W-1:0] sd_credit_left,

    // credits returned by kb_wmem
    input wire [LANES-1:0] sd_credit,
    input wire [     23:0] ft_credit,

    // engine outputs
    input wire [                                  FLIPS-1:0] eng_tog_valid,
    input wire [FLIPS*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] eng_tog_carrier,
    input wire [                                FLIPS*5-1:0] eng_tog_bank,
    input wire [                        FLIPS*`KB_ROW_W-1:0] eng_tog_row,
    input wire [                        FLIPS*`KB_ROW_W-1:0] eng_tog_col,
    input wire [                                  FLIPS-1:0] eng_cross_valid,
    input wire [FLIPS*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] eng_cross_carrier,
    input wire [                    FLIPS*$clog2(LANES)-1:0] eng_cross_lane,
    input wire [                 FLIPS*(`KB_SLOT_W+Q_W)-1:0] eng_cross_addr,
    input wire [                        FLIPS*`KB_GEN_W-1:0] eng_cross_gen,
    input wire [                        FLIPS*`KB_SYN_W-1:0] eng_cross_delta,
    input wire [                                  FLIPS-1:0] eng_own_valid,
    input wire [FLIPS*(CARRIERS>1?$clog2(CARRIERS) : 1)-1:0] eng_own_carrier,
    input wire [                    FLIPS*$clog2(LANES)-1:0] eng_own_lane,
    input wire [                 FLIPS*(`KB_SLOT_W+Q_W)-1:0] eng_own_addr,
    input wire [                        FLIPS*`KB_GEN_W-1:0] eng_own_gen,
    input wire [                        FLIPS*`KB_SYN_W-1:0] eng_own_delta,

    // writes to kb_wmem
    output wire [                 LANES-1:0] sd_valid,
    output wire [LANES*(`KB_SLOT_W+Q_W)-1:0] sd_addr,
    output wire [       LANES*`KB_GEN_W-1:0] sd_gen,
    output wire [       LANES*`KB_SYN_W-1:0] sd_delta,
    output wire [                      23:0] ft_valid,
    output wire [          24*`KB_ROW_W-1:0] ft_row,
    output wire [          24*`KB_ROW_W-1:0] ft_col
);

  localparam V = VALIDATE;
  localparam LANE_W = $clog2(LANES);
  localparam ADDR_W = `KB_SLOT_W + Q_W;
  localparam GEN_W = `KB_GEN_W;
  localparam ROW_W = `KB_ROW_W;
  localparam SYN_W = `KB_SYN_W;
  localparam CARRIER_W = (CARRIERS > 1) ? $clog2(CARRIERS) : 1;
  localparam [CARRIER_W-1:0] SELF = CARRIER;
  localparam FT_BANKS = 24;
  localparam BANK_W = 5;
  localparam OFFSETS = 4;

  // a result validated in cycle t writes at offset k in cycle t + FIRST + k, which is
  // list slot FIRST + k in cycle t and FIRST + k - 1 after the shift
  localparam FIRST = 4;

  localparam [CRED_W-1:0] SD_START = SD_CREDITS;
  localparam [CRED_W-1:0] FT_START = FT_CREDITS;

  // flip bank reservations, read by kb_supd_bank_chk only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FT_BANKS*LIST-1:0] ft_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar b;
  genvar e;
  genvar k;
  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_lane
      reg  [          LIST-1:0] pending_reg;
      reg  [   LIST*ADDR_W-1:0] addr_reg;
      reg  [        CRED_W-1:0] credit_reg;
      wire [       OFFSETS-1:0] reserve;
      wire [OFFSETS*ADDR_W-1:0] reserve_addr;

      // this cycle's reservations by offset, one result at most per offset
      for (k = 0; k < OFFSETS; k = k + 1) begin : g_offset
        reg taken;
        reg [ADDR_W-1:0] addr;
        wire [V*ADDR_W-1:0] cross_addr;
        for (genvar i = 0; i < V; i = i + 1) begin : g_cand
          if (k < 3) begin : g_flip
            assign cross_addr[i*ADDR_W+:ADDR_W] = cand_cross_addr[(i*3+k)*ADDR_W+:ADDR_W];
          end else begin : g_none
            assign cross_addr[i*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
          end
        end
        always @(*) begin : pick
          integer index;
          taken = 1'b0;
          addr  = {ADDR_W{1'b0}};
          for (index = 0; index < V; index = index + 1) begin
            if (applied[index] && sd_mask[(index*LANES+b)*OFFSETS+k]) begin
              taken = 1'b1;
              if (cand_count[index*2+:2] == k[1:0]) begin
                addr = addr | cand_own_addr[index*ADDR_W+:ADDR_W];
              end else begin
                addr = addr | cross_addr[index*ADDR_W+:ADDR_W];
              end
            end
          end
        end
        assign reserve[k] = taken;
        assign reserve_addr[k*ADDR_W+:ADDR_W] = addr;
      end

      // shift by one cycle and add the new reservations
      wire [LIST-1:0] pending_next;
      wire [LIST*ADDR_W-1:0] addr_next;
      for (e = 0; e < LIST; e = e + 1) begin : g_slot
        wire shifted;
        wire [ADDR_W-1:0] shifted_addr;
        if (e + 1 < LIST) begin : g_shift
          assign shifted = pending_reg[e+1];
          assign shifted_addr = addr_reg[(e+1)*ADDR_W+:ADDR_W];
        end else begin : g_end
          assign shifted = 1'b0;
          assign shifted_addr = {ADDR_W{1'b0}};
        end
        if ((e >= FIRST - 1) && (e < FIRST - 1 + OFFSETS)) begin : g_new
          assign pending_next[e] = shifted || reserve[e-FIRST+1];
          assign addr_next[e*ADDR_W+:ADDR_W] = reserve[e-FIRST+1] ?
              reserve_addr[(e-FIRST+1)*ADDR_W+:ADDR_W] : shifted_addr;
        end else begin : g_old
          assign pending_next[e] = shifted;
          assign addr_next[e*ADDR_W+:ADDR_W] = shifted_addr;
        end
      end

      // credits come back from kb_wmem, reservations take them, a flush returns them
      wire [CRED_W-1:0] taken_count = {{(CRED_W - 1) {1'b0}}, reserve[0]} +
          {{(CRED_W - 1) {1'b0}}, reserve[1]} + {{(CRED_W - 1) {1'b0}}, reserve[2]} +
          {{(CRED_W - 1) {1'b0}}, reserve[3]};
      reg [CRED_W-1:0] cancelled;
      always @(*) begin : cancel_count
        integer slot;
        cancelled = {CRED_W{1'b0}};
        for (slot = 1; slot < LIST; slot = slot + 1) begin
          cancelled = cancelled + {{(CRED_W - 1) {1'b0}}, pending_reg[slot]};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          pending_reg <= {LIST{1'b0}};
          credit_reg  <= SD_START;
        end else if (flush) begin
          pending_reg <= {LIST{1'b0}};
          credit_reg  <= credit_reg + {{(CRED_W - 1) {1'b0}}, sd_credit[b]} + cancelled;
        end else begin
          pending_reg <= pending_next;
          credit_reg  <= credit_reg + {{(CRED_W - 1) {1'b0}}, sd_credit[b]} - taken_count;
        end
      end

      always @(posedge clk) begin
        addr_reg <= addr_next;
      end

      assign sd_pending[b*LIST+:LIST] = pending_reg;
      assign sd_pending_addr[b*LIST*ADDR_W+:LIST*ADDR_W] = addr_reg;
      assign sd_credit_left[b*CRED_W+:CRED_W] = credit_reg;
      for (k = 0; k < OFFSETS; k = k + 1) begin : g_taken
        if (FIRST + k < LIST) begin : g_listed
          assign sd_taken[b*OFFSETS+k] = pending_reg[FIRST+k];
        end else begin : g_free
          assign sd_taken[b*OFFSETS+k] = 1'b0;
        end
      end

      // the deltas of the engines, one per bank and cycle by construction
      reg              write_valid_reg;
      reg [ADDR_W-1:0] write_addr_reg;
      reg [ GEN_W-1:0] write_gen_reg;
      reg [ SYN_W-1:0] write_delta_reg;
      reg              select_valid;
      reg [ADDR_W-1:0] select_addr;
      reg [ GEN_W-1:0] select_gen;
      reg [ SYN_W-1:0] select_delta;

      always @(*) begin : select
        integer engine;
        select_valid = 1'b0;
        select_addr  = {ADDR_W{1'b0}};
        select_gen   = {GEN_W{1'b0}};
        select_delta = {SYN_W{1'b0}};
        for (engine = 0; engine < FLIPS; engine = engine + 1) begin
          if (eng_cross_valid[engine] && (eng_cross_carrier[engine*CARRIER_W+:CARRIER_W] == SELF) &&
              (eng_cross_lane[engine*LANE_W+:LANE_W] == b[LANE_W-1:0])) begin
            select_valid = 1'b1;
            select_addr  = select_addr | eng_cross_addr[engine*ADDR_W+:ADDR_W];
            select_gen   = select_gen | eng_cross_gen[engine*GEN_W+:GEN_W];
            select_delta = select_delta | eng_cross_delta[engine*SYN_W+:SYN_W];
          end
          if (eng_own_valid[engine] && (eng_own_carrier[engine*CARRIER_W+:CARRIER_W] == SELF) &&
              (eng_own_lane[engine*LANE_W+:LANE_W] == b[LANE_W-1:0])) begin
            select_valid = 1'b1;
            select_addr  = select_addr | eng_own_addr[engine*ADDR_W+:ADDR_W];
            select_gen   = select_gen | eng_own_gen[engine*GEN_W+:GEN_W];
            select_delta = select_delta | eng_own_delta[engine*SYN_W+:SYN_W];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          write_valid_reg <= 1'b0;
        end else begin
          write_valid_reg <= select_valid && !flush;
        end
      end

      always @(posedge clk) begin
        write_addr_reg  <= select_addr;
        write_gen_reg   <= select_gen;
        write_delta_reg <= select_delta;
      end

      assign sd_valid[b] = write_valid_reg;
      assign sd_addr[b*ADDR_W+:ADDR_W] = write_addr_reg;
      assign sd_gen[b*GEN_W+:GEN_W] = write_gen_reg;
      assign sd_delta[b*SYN_W+:SYN_W] = write_delta_reg;
    end

    for (b = 0; b < FT_BANKS; b = b + 1) begin : g_flip
      reg  [   LIST-1:0] pending_reg;
      reg  [ CRED_W-1:0] credit_reg;
      wire [OFFSETS-1:0] reserve;

      for (k = 0; k < OFFSETS; k = k + 1) begin : g_offset
        reg taken;
        always @(*) begin : pick
          integer index;
          taken = 1'b0;
          for (index = 0; index < V; index = index + 1) begin
            if (applied[index] && ft_mask[(index*FT_BANKS+b)*OFFSETS+k]) begin
              taken = 1'b1;
            end
          end
        end
        assign reserve[k] = taken;
      end

      wire [LIST-1:0] pending_next;
      for (e = 0; e < LIST; e = e + 1) begin : g_slot
        wire shifted;
        if (e + 1 < LIST) begin : g_shift
          assign shifted = pending_reg[e+1];
        end else begin : g_end
          assign shifted = 1'b0;
        end
        if ((e >= FIRST - 1) && (e < FIRST - 1 + OFFSETS)) begin : g_new
          assign pending_next[e] = shifted || reserve[e-FIRST+1];
        end else begin : g_old
          assign pending_next[e] = shifted;
        end
      end

      wire [CRED_W-1:0] taken_count = {{(CRED_W - 1) {1'b0}}, reserve[0]} +
          {{(CRED_W - 1) {1'b0}}, reserve[1]} + {{(CRED_W - 1) {1'b0}}, reserve[2]};
      reg [CRED_W-1:0] cancelled;
      always @(*) begin : cancel_count
        integer slot;
        cancelled = {CRED_W{1'b0}};
        for (slot = 1; slot < LIST; slot = slot + 1) begin
          cancelled = cancelled + {{(CRED_W - 1) {1'b0}}, pending_reg[slot]};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          pending_reg <= {LIST{1'b0}};
          credit_reg  <= FT_START;
        end else if (flush) begin
          pending_reg <= {LIST{1'b0}};
          credit_reg  <= credit_reg + {{(CRED_W - 1) {1'b0}}, ft_credit[b]} + cancelled;
        end else begin
          pending_reg <= pending_next;
          credit_reg  <= credit_reg + {{(CRED_W - 1) {1'b0}}, ft_credit[b]} - taken_count;
        end
      end

      assign ft_pending[b*LIST+:LIST] = pending_reg;
      assign ft_credit_left[b*CRED_W+:CRED_W] = credit_reg;
      for (k = 0; k < OFFSETS; k = k + 1) begin : g_taken
        if (FIRST + k < LIST) begin : g_listed
          assign ft_taken[b*OFFSETS+k] = pending_reg[FIRST+k];
        end else begin : g_free
          assign ft_taken[b*OFFSETS+k] = 1'b0;
        end
      end

      // the toggles of the engines
      reg             toggle_valid_reg;
      reg [ROW_W-1:0] toggle_row_reg;
      reg [ROW_W-1:0] toggle_col_reg;
      reg             select_valid;
      reg [ROW_W-1:0] select_row;
      reg [ROW_W-1:0] select_col;

      always @(*) begin : select
        integer engine;
        select_valid = 1'b0;
        select_row   = {ROW_W{1'b0}};
        select_col   = {ROW_W{1'b0}};
        for (engine = 0; engine < FLIPS; engine = engine + 1) begin
          if (eng_tog_valid[engine] && (eng_tog_carrier[engine*CARRIER_W+:CARRIER_W] == SELF) &&
              (eng_tog_bank[engine*BANK_W+:BANK_W] == b[BANK_W-1:0])) begin
            select_valid = 1'b1;
            select_row   = select_row | eng_tog_row[engine*ROW_W+:ROW_W];
            select_col   = select_col | eng_tog_col[engine*ROW_W+:ROW_W];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          toggle_valid_reg <= 1'b0;
        end else begin
          toggle_valid_reg <= select_valid && !flush;
        end
      end

      always @(posedge clk) begin
        toggle_row_reg <= select_row;
        toggle_col_reg <= select_col;
      end

      assign ft_valid[b] = toggle_valid_reg;
      assign ft_row[b*ROW_W+:ROW_W] = toggle_row_reg;
      assign ft_col[b*ROW_W+:ROW_W] = toggle_col_reg;
    end
  endgenerate

endmodule
