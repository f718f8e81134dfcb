`include "kb_defs.vh"

module kb_top #(
    parameter CARRIERS = `KB_CARRIERS,
    parameter LANES    = `KB_LANES,
    parameter ROWS     = `KB_ROWS,
    parameter INTERVAL = `KB_INTERVAL,
    parameter FLOOR    = `KB_FLOOR
) (
    input wire clk,
    input wire rst_n,

    // line side, carrier c in slice c
    input  wire [CARRIERS*`KB_LINE_W-1:0] s_line_data,
    input  wire [           CARRIERS-1:0] s_line_valid,
    output wire [CARRIERS*`KB_LINE_W-1:0] m_line_data,
    output wire [           CARRIERS-1:0] m_line_valid,

    // client side
    input  wire [CARRIERS*`KB_CLIENT_W-1:0] s_axis_tdata,
    input  wire [             CARRIERS-1:0] s_axis_tvalid,
    output wire [             CARRIERS-1:0] s_axis_tready,
    output wire [CARRIERS*`KB_CLIENT_W-1:0] m_axis_tdata,
    output wire [             CARRIERS-1:0] m_axis_tvalid,
    input  wire [             CARRIERS-1:0] m_axis_tready,
    output wire [             CARRIERS-1:0] m_axis_tlast,
    output wire [             CARRIERS-1:0] m_axis_tuser,

    // registers
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [  `KB_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [  `KB_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [`KB_APB_DATA_W/8-1:0] s_apb_pstrb,
    input  wire [                 2:0] s_apb_pprot,
    output wire [  `KB_APB_DATA_W-1:0] s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,
    output wire                        irq
);

  localparam CARRIER_W = (CARRIERS > 1) ? $clog2(CARRIERS) : 1;
  localparam Q_W = $clog2((ROWS + LANES - 1) / LANES);
  localparam ADDR_W = `KB_SLOT_W + Q_W;
  localparam SIDE_W = CARRIER_W + `KB_EPOCH_W + `KB_SLOT_W + `KB_GEN_W + Q_W;
  localparam SLOT_W = `KB_SLOT_W;
  localparam ROW_W = `KB_ROW_W;
  localparam SYN_W = `KB_SYN_W;
  localparam POS_W = `KB_POS_W;
  localparam GEN_W = `KB_GEN_W;
  localparam EPOCH_W = `KB_EPOCH_W;
  localparam SETS = `KB_SET_SLOTS;
  localparam FLIP_BANKS = `KB_BLOCK_SLOTS * 4;
  localparam LINE_W = `KB_LINE_W;
  localparam CLIENT_W = `KB_CLIENT_W;
  localparam HEADER_W = `KB_HEADER_W;
  localparam WEIGHT_W = `KB_WEIGHT_W;
  localparam STATE_W = 2;
  localparam BP_LIMIT_W = 16;
  localparam ROW_COUNT_W = $clog2(ROWS + 1);
  localparam LANE_COUNT_W = $clog2(LANES + 1);
  localparam INTERVAL_COUNT_W = $clog2(LANES * INTERVAL + 1);

  // applied settings
  wire [CARRIERS-1:0] rx_enable;
  wire [CARRIERS-1:0] skip_off;
  wire [CARRIERS*BP_LIMIT_W-1:0] bp_limit;
  wire [CARRIERS-1:0] tx_enable;
  wire [CARRIERS*WEIGHT_W-1:0] weight;

  // carrier state
  wire [CARRIERS-1:0] flush;
  wire [CARRIERS*2-1:0] flush_cause;
  wire [CARRIERS-1:0] lock_event;
  wire [CARRIERS*STATE_W-1:0] rx_state;
  wire [CARRIERS-1:0] rx_lock;
  wire [CARRIERS-1:0] mark_valid;
  wire [CARRIERS-1:0] tx_block_start;
  wire [CARRIERS-1:0] tx_running;
  wire [CARRIERS-1:0] tx_underrun;
  wire [CARRIERS-1:0] tx_justify;
  wire [CARRIERS*HEADER_W-1:0] rx_header;
  wire [CARRIERS-1:0] backpressure;
  wire [CARRIERS*2-1:0] client_drop;
  wire [CARRIERS-1:0] block_delivered;
  wire [CARRIERS-1:0] block_priming;
  wire [CARRIERS*ROW_COUNT_W-1:0] corr_ones;
  wire [CARRIERS*ROW_COUNT_W-1:0] corr_zeros;

  // window state
  wire [CARRIERS*EPOCH_W-1:0] win_epoch;
  wire [CARRIERS*SETS*GEN_W-1:0] win_gen;
  wire [CARRIERS*SETS-1:0] win_active;
  wire [CARRIERS*SLOT_W-1:0] win_forming;
  wire [CARRIERS*SLOT_W-1:0] win_oldest;
  wire [CARRIERS*SLOT_W-1:0] win_retire_slot;
  wire [CARRIERS*(ROW_W+1)-1:0] win_retire_ng;
  wire [CARRIERS-1:0] win_leave;
  wire [CARRIERS-1:0] win_leave_next;
  wire [CARRIERS-1:0] win_clearing;

  // rows of each forming block and the judging backlog, for the leave cutoff
  wire [CARRIERS-1:0] delta_valid;
  wire [CARRIERS*ROW_W-1:0] delta_row;
  wire [CARRIERS*`KB_BACKLOG_W-1:0] result_backlog;

  // syndrome store traffic
  wire [CARRIERS*LANES-1:0] rd_valid;
  wire [CARRIERS*LANES*ADDR_W-1:0] rd_addr;
  wire [CARRIERS*LANES*SYN_W-1:0] rd_data;
  wire [CARRIERS*LANES-1:0] wr_valid;
  wire [CARRIERS*LANES*ADDR_W-1:0] wr_addr;
  wire [CARRIERS*LANES-1:0] wr_nonzero;
  wire [CARRIERS*LANES-1:0] sd_valid;
  wire [CARRIERS*LANES*ADDR_W-1:0] sd_addr;
  wire [CARRIERS*LANES*GEN_W-1:0] sd_gen;
  wire [CARRIERS*LANES*SYN_W-1:0] sd_delta;
  wire [CARRIERS*LANES-1:0] sd_credit;
  wire [CARRIERS*FLIP_BANKS-1:0] ft_valid;
  wire [CARRIERS*FLIP_BANKS*ROW_W-1:0] ft_row;
  wire [CARRIERS*FLIP_BANKS*ROW_W-1:0] ft_col;
  wire [CARRIERS*FLIP_BANKS*GEN_W-1:0] ft_gen;
  wire [CARRIERS*FLIP_BANKS-1:0] ft_credit;

  // engine requests, results, issues and releases
  wire [LANES-1:0] eng_valid;
  wire [LANES*SYN_W-1:0] eng_syndrome;
  wire [LANES*POS_W-1:0] eng_limit;
  wire [LANES*SIDE_W-1:0] eng_side;
  wire [LANES-1:0] res_valid;
  wire [LANES*2-1:0] res_status;
  wire [LANES*2-1:0] res_count;
  wire [LANES*POS_W-1:0] res_pos0;
  wire [LANES*POS_W-1:0] res_pos1;
  wire [LANES*POS_W-1:0] res_pos2;
  wire [LANES*SIDE_W-1:0] res_side;
  wire [LANES-1:0] iss_valid;
  wire [LANES*CARRIER_W-1:0] iss_carrier;
  wire [LANES*ADDR_W-1:0] iss_addr;
  wire [LANES-1:0] rel_valid;
  wire [LANES*CARRIER_W-1:0] rel_carrier;
  wire [LANES*ADDR_W-1:0] rel_addr;
  wire [LANES-1:0] rel_dirty;
  wire [CARRIERS*LANES-1:0] judged_rel_valid;
  wire [CARRIERS*LANES*ADDR_W-1:0] judged_rel_addr;
  wire [CARRIERS*LANES-1:0] judged_rel_dirty;
  wire [CARRIERS-1:0] credit_ok;
  wire [CARRIERS*LANE_COUNT_W-1:0] rejected;

  // statistics
  wire interval_start;
  wire [CARRIERS*INTERVAL_COUNT_W-1:0] interval_slots;
  wire [CARRIERS-1:0] interval_active;
  wire [CARRIERS*LANE_COUNT_W-1:0] slots_used;
  wire [CARRIERS*ROW_COUNT_W-1:0] leave_nonzero;

  genvar c;
  genvar l;

  // per-carrier datapath
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
      wire info_valid;
      wire [ROWS-`KB_PARITY-1:0] info_data;
      wire [ROW_W-1:0] info_row;
      wire info_credit;
      wire row_valid;
      wire row_ready;
      wire [ROWS-1:0] row_data;
      wire [ROW_W-1:0] row_index;
      wire row_block0;
      wire [1:0] mark_block;
      wire guard_valid;
      wire [SLOT_W-1:0] guard_slot;
      wire [ROW_W-1:0] guard_row;
      wire ret_valid;
      wire [SLOT_W-1:0] ret_slot;
      wire [ROW_W-1:0] ret_row;
      wire [ROWS-1:0] ret_data;
      wire [ROWS-1:0] ret_flip;
      wire syn_valid;
      wire [ROW_W-1:0] syn_row;
      wire [SLOT_W-1:0] syn_slot;
      wire [GEN_W-1:0] syn_gen;
      wire [SYN_W-1:0] syn_delta;
      wire syn_last;

      assign delta_valid[c] = syn_valid;
      assign delta_row[c*ROW_W+:ROW_W] = syn_row;

      kb_txfrm #(
          .ROWS(ROWS)
      ) u_txfrm (
          .clk           (clk),
          .rst_n         (rst_n),
          .tx_enable     (tx_enable[c]),
          .s_axis_tdata  (s_axis_tdata[c*CLIENT_W+:CLIENT_W]),
          .s_axis_tvalid (s_axis_tvalid[c]),
          .s_axis_tready (s_axis_tready[c]),
          .info_valid    (info_valid),
          .info_data     (info_data),
          .info_row      (info_row),
          .info_credit   (info_credit),
          .tx_block_start(tx_block_start[c]),
          .tx_running    (tx_running[c]),
          .tx_underrun   (tx_underrun[c]),
          .tx_justify    (tx_justify[c])
      );

      kb_enc #(
          .ROWS(ROWS)
      ) u_enc (
          .clk           (clk),
          .rst_n         (rst_n),
          .tx_enable     (tx_enable[c]),
          .tx_block_start(tx_block_start[c]),
          .info_valid    (info_valid),
          .info_data     (info_data),
          .info_row      (info_row),
          .info_credit   (info_credit),
          .m_line_data   (m_line_data[c*LINE_W+:LINE_W]),
          .m_line_valid  (m_line_valid[c])
      );

      kb_rxsync #(
          .ROWS    (ROWS),
          .MARK_LAT(`KB_MARK_LAT)
      ) u_rxsync (
          .clk         (clk),
          .rst_n       (rst_n),
          .rx_enable   (rx_enable[c]),
          .s_line_data (s_line_data[c*LINE_W+:LINE_W]),
          .s_line_valid(s_line_valid[c]),
          .row_valid   (row_valid),
          .row_ready   (row_ready),
          .row_data    (row_data),
          .row_index   (row_index),
          .row_block0  (row_block0),
          .win_clearing(win_clearing[c]),
          .mark_valid  (mark_valid[c]),
          .mark_block  (mark_block),
          .flush       (flush[c]),
          .flush_cause (flush_cause[c*2+:2]),
          .lock_event  (lock_event[c]),
          .rx_state    (rx_state[c*STATE_W+:STATE_W])
      );

      kb_syn #(
          .ROWS(ROWS)
      ) u_syn (
          .clk        (clk),
          .rst_n      (rst_n),
          .flush      (flush[c]),
          .row_valid  (row_valid),
          .row_ready  (row_ready),
          .row_data   (row_data),
          .row_index  (row_index),
          .row_block0 (row_block0),
          .win_forming(win_forming[c*SLOT_W+:SLOT_W]),
          .win_gen    (win_gen[c*SETS*GEN_W+:SETS*GEN_W]),
          .syn_valid  (syn_valid),
          .syn_row    (syn_row),
          .syn_slot   (syn_slot),
          .syn_gen    (syn_gen),
          .syn_delta  (syn_delta),
          .syn_last   (syn_last)
      );

      kb_wmem #(
          .ROWS (ROWS),
          .LANES(LANES)
      ) u_wmem (
          .clk            (clk),
          .rst_n          (rst_n),
          .flush          (flush[c]),
          .row_valid      (row_valid),
          .row_ready      (row_ready),
          .row_data       (row_data),
          .row_index      (row_index),
          .row_block0     (row_block0),
          .ret_valid      (ret_valid),
          .ret_slot       (ret_slot),
          .ret_row        (ret_row),
          .ret_data       (ret_data),
          .ret_flip       (ret_flip),
          .guard_valid    (guard_valid),
          .guard_slot     (guard_slot),
          .guard_row      (guard_row),
          .syn_valid      (syn_valid),
          .syn_row        (syn_row),
          .syn_slot       (syn_slot),
          .syn_gen        (syn_gen),
          .syn_delta      (syn_delta),
          .syn_last       (syn_last),
          .sd_valid       (sd_valid[c*LANES+:LANES]),
          .sd_addr        (sd_addr[c*LANES*ADDR_W+:LANES*ADDR_W]),
          .sd_gen         (sd_gen[c*LANES*GEN_W+:LANES*GEN_W]),
          .sd_delta       (sd_delta[c*LANES*SYN_W+:LANES*SYN_W]),
          .sd_credit      (sd_credit[c*LANES+:LANES]),
          .ft_valid       (ft_valid[c*FLIP_BANKS+:FLIP_BANKS]),
          .ft_row         (ft_row[c*FLIP_BANKS*ROW_W+:FLIP_BANKS*ROW_W]),
          .ft_col         (ft_col[c*FLIP_BANKS*ROW_W+:FLIP_BANKS*ROW_W]),
          .ft_gen         (ft_gen[c*FLIP_BANKS*GEN_W+:FLIP_BANKS*GEN_W]),
          .ft_credit      (ft_credit[c*FLIP_BANKS+:FLIP_BANKS]),
          .rd_valid       (rd_valid[c*LANES+:LANES]),
          .rd_addr        (rd_addr[c*LANES*ADDR_W+:LANES*ADDR_W]),
          .rd_data        (rd_data[c*LANES*SYN_W+:LANES*SYN_W]),
          .wr_valid       (wr_valid[c*LANES+:LANES]),
          .wr_addr        (wr_addr[c*LANES*ADDR_W+:LANES*ADDR_W]),
          .wr_nonzero     (wr_nonzero[c*LANES+:LANES]),
          .win_epoch      (win_epoch[c*EPOCH_W+:EPOCH_W]),
          .win_gen        (win_gen[c*SETS*GEN_W+:SETS*GEN_W]),
          .win_active     (win_active[c*SETS+:SETS]),
          .win_forming    (win_forming[c*SLOT_W+:SLOT_W]),
          .win_oldest     (win_oldest[c*SLOT_W+:SLOT_W]),
          .win_retire_slot(win_retire_slot[c*SLOT_W+:SLOT_W]),
          .win_retire_ng  (win_retire_ng[c*(ROW_W+1)+:ROW_W+1]),
          .win_leave      (win_leave[c]),
          .win_leave_next (win_leave_next[c]),
          .win_clearing   (win_clearing[c])
      );

      kb_out #(
          .ROWS    (ROWS),
          .MARK_LAT(`KB_MARK_LAT),
          .RET_LAT (`KB_RET_LAT)
      ) u_out (
          .clk            (clk),
          .rst_n          (rst_n),
          .flush          (flush[c]),
          .mark_valid     (mark_valid[c]),
          .mark_block     (mark_block),
          .bp_limit       (bp_limit[c*BP_LIMIT_W+:BP_LIMIT_W]),
          .guard_valid    (guard_valid),
          .guard_slot     (guard_slot),
          .guard_row      (guard_row),
          .ret_valid      (ret_valid),
          .ret_slot       (ret_slot),
          .ret_row        (ret_row),
          .ret_data       (ret_data),
          .ret_flip       (ret_flip),
          .m_axis_tdata   (m_axis_tdata[c*CLIENT_W+:CLIENT_W]),
          .m_axis_tvalid  (m_axis_tvalid[c]),
          .m_axis_tready  (m_axis_tready[c]),
          .m_axis_tlast   (m_axis_tlast[c]),
          .m_axis_tuser   (m_axis_tuser[c]),
          .rx_header      (rx_header[c*HEADER_W+:HEADER_W]),
          .corr_ones      (corr_ones[c*ROW_COUNT_W+:ROW_COUNT_W]),
          .corr_zeros     (corr_zeros[c*ROW_COUNT_W+:ROW_COUNT_W]),
          .block_delivered(block_delivered[c]),
          .block_priming  (block_priming[c]),
          .client_drop    (client_drop[c*2+:2]),
          .backpressure   (backpressure[c])
      );
    end
  endgenerate

  // shared decoding pool
  kb_sched #(
      .CARRIERS(CARRIERS),
      .LANES   (LANES),
      .ROWS    (ROWS),
      .INTERVAL(INTERVAL),
      .FLOOR   (FLOOR),
      .RD_LAT  (`KB_RD_LAT)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .rx_enable       (rx_enable),
      .rx_lock         (rx_lock),
      .skip_off        (skip_off),
      .weight          (weight),
      .credit_ok       (credit_ok),
      .win_epoch       (win_epoch),
      .win_gen         (win_gen),
      .win_active      (win_active),
      .win_oldest      (win_oldest),
      .win_retire_slot (win_retire_slot),
      .win_retire_ng   (win_retire_ng),
      .win_leave       (win_leave),
      .win_leave_next  (win_leave_next),
      .syn_valid       (delta_valid),
      .syn_row         (delta_row),
      .result_backlog  (result_backlog),
      .wr_valid        (wr_valid),
      .wr_addr         (wr_addr),
      .wr_nonzero      (wr_nonzero),
      .rel_valid       (rel_valid),
      .rel_carrier     (rel_carrier),
      .rel_addr        (rel_addr),
      .rel_dirty       (rel_dirty),
      .judged_rel_valid(judged_rel_valid),
      .judged_rel_addr (judged_rel_addr),
      .judged_rel_dirty(judged_rel_dirty),
      .rd_valid        (rd_valid),
      .rd_addr         (rd_addr),
      .rd_data         (rd_data),
      .eng_valid       (eng_valid),
      .eng_syndrome    (eng_syndrome),
      .eng_limit       (eng_limit),
      .eng_side        (eng_side),
      .iss_valid       (iss_valid),
      .iss_carrier     (iss_carrier),
      .iss_addr        (iss_addr),
      .interval_start  (interval_start),
      .interval_slots  (interval_slots),
      .interval_active (interval_active),
      .slots_used      (slots_used),
      .leave_nonzero   (leave_nonzero)
  );

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_engine
      kb_bch #(
          .ROWS  (ROWS),
          .SIDE_W(SIDE_W)
      ) u_bch (
          .clk       (clk),
          .rst_n     (rst_n),
          .s_valid   (eng_valid[l]),
          .s_syndrome(eng_syndrome[l*SYN_W+:SYN_W]),
          .s_limit   (eng_limit[l*POS_W+:POS_W]),
          .s_side    (eng_side[l*SIDE_W+:SIDE_W]),
          .m_valid   (res_valid[l]),
          .m_status  (res_status[l*2+:2]),
          .m_count   (res_count[l*2+:2]),
          .m_pos0    (res_pos0[l*POS_W+:POS_W]),
          .m_pos1    (res_pos1[l*POS_W+:POS_W]),
          .m_pos2    (res_pos2[l*POS_W+:POS_W]),
          .m_side    (res_side[l*SIDE_W+:SIDE_W])
      );
    end
  endgenerate

  kb_supd #(
      .CARRIERS(CARRIERS),
      .LANES   (LANES),
      .ROWS    (ROWS)
  ) u_supd (
      .clk             (clk),
      .rst_n           (rst_n),
      .res_valid       (res_valid),
      .res_status      (res_status),
      .res_count       (res_count),
      .res_pos0        (res_pos0),
      .res_pos1        (res_pos1),
      .res_pos2        (res_pos2),
      .res_side        (res_side),
      .iss_valid       (iss_valid),
      .iss_carrier     (iss_carrier),
      .iss_addr        (iss_addr),
      .win_epoch       (win_epoch),
      .win_gen         (win_gen),
      .win_active      (win_active),
      .win_forming     (win_forming),
      .win_oldest      (win_oldest),
      .win_retire_slot (win_retire_slot),
      .win_retire_ng   (win_retire_ng),
      .win_leave       (win_leave),
      .skip_off        (skip_off),
      .sd_valid        (sd_valid),
      .sd_addr         (sd_addr),
      .sd_gen          (sd_gen),
      .sd_delta        (sd_delta),
      .sd_credit       (sd_credit),
      .ft_valid        (ft_valid),
      .ft_row          (ft_row),
      .ft_col          (ft_col),
      .ft_gen          (ft_gen),
      .ft_credit       (ft_credit),
      .rel_valid       (rel_valid),
      .rel_carrier     (rel_carrier),
      .rel_addr        (rel_addr),
      .rel_dirty       (rel_dirty),
      .judged_rel_valid(judged_rel_valid),
      .judged_rel_addr (judged_rel_addr),
      .judged_rel_dirty(judged_rel_dirty),
      .credit_ok       (credit_ok),
      .rejected        (rejected),
      .result_backlog  (result_backlog)
  );

  // control
  wire snap;
  wire snap_clear;
  wire [CARRIERS*32-1:0] snap_corr_ones;
  wire [CARRIERS*32-1:0] snap_corr_zeros;
  wire [CARRIERS*32-1:0] snap_uncorr;
  wire [CARRIERS*32-1:0] snap_nonzero;
  wire [CARRIERS*48-1:0] snap_slots;
  wire [CARRIERS*32-1:0] snap_slots_min;
  wire [CARRIERS*32-1:0] snap_blocks;
  wire [CARRIERS*32-1:0] snap_priming;
  wire [CARRIERS*32-1:0] snap_client_drop;
  wire [CARRIERS*32-1:0] snap_tx_underrun;
  wire [CARRIERS*32-1:0] snap_tx_justify;
  wire [CARRIERS*32-1:0] snap_lock_loss;

  kb_regs #(
      .CARRIERS(CARRIERS),
      .LANES   (LANES),
      .ROWS    (ROWS)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq),
      .interval_start  (interval_start),
      .mark_valid      (mark_valid),
      .tx_block_start  (tx_block_start),
      .rx_state        (rx_state),
      .tx_running      (tx_running),
      .win_clearing    (win_clearing),
      .rx_header       (rx_header),
      .flush           (flush),
      .flush_cause     (flush_cause),
      .lock_event      (lock_event),
      .backpressure    (backpressure),
      .client_drop     (client_drop),
      .tx_underrun     (tx_underrun),
      .leave_nonzero   (leave_nonzero),
      .rx_lock         (rx_lock),
      .rx_enable       (rx_enable),
      .skip_off        (skip_off),
      .bp_limit        (bp_limit),
      .tx_enable       (tx_enable),
      .weight          (weight),
      .snap            (snap),
      .snap_clear      (snap_clear),
      .snap_corr_ones  (snap_corr_ones),
      .snap_corr_zeros (snap_corr_zeros),
      .snap_uncorr     (snap_uncorr),
      .snap_nonzero    (snap_nonzero),
      .snap_slots      (snap_slots),
      .snap_slots_min  (snap_slots_min),
      .snap_blocks     (snap_blocks),
      .snap_priming    (snap_priming),
      .snap_client_drop(snap_client_drop),
      .snap_tx_underrun(snap_tx_underrun),
      .snap_tx_justify (snap_tx_justify),
      .snap_lock_loss  (snap_lock_loss)
  );

  kb_stat #(
      .CARRIERS(CARRIERS),
      .LANES   (LANES),
      .ROWS    (ROWS),
      .INTERVAL(INTERVAL)
  ) u_stat (
      .clk             (clk),
      .rst_n           (rst_n),
      .snap            (snap),
      .snap_clear      (snap_clear),
      .corr_ones       (corr_ones),
      .corr_zeros      (corr_zeros),
      .rejected        (rejected),
      .leave_nonzero   (leave_nonzero),
      .slots_used      (slots_used),
      .block_delivered (block_delivered),
      .block_priming   (block_priming),
      .client_drop     (client_drop),
      .tx_underrun     (tx_underrun),
      .tx_justify      (tx_justify),
      .lock_loss       (flush),
      .interval_start  (interval_start),
      .interval_slots  (interval_slots),
      .interval_active (interval_active),
      .snap_corr_ones  (snap_corr_ones),
      .snap_corr_zeros (snap_corr_zeros),
      .snap_uncorr     (snap_uncorr),
      .snap_nonzero    (snap_nonzero),
      .snap_slots      (snap_slots),
      .snap_slots_min  (snap_slots_min),
      .snap_blocks     (snap_blocks),
      .snap_priming    (snap_priming),
      .snap_client_drop(snap_client_drop),
      .snap_tx_underrun(snap_tx_underrun),
      .snap_tx_justify (snap_tx_justify),
      .snap_lock_loss  (snap_lock_loss)
  );

endmodule
