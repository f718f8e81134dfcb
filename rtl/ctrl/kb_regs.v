`include "kb_defs.vh"

module kb_regs #(
    parameter CARRIERS    = `KB_CARRIERS,
    parameter LANES       = `KB_LANES,
    parameter ROWS        = `KB_ROWS,
    parameter COUNTER_W   = 32,
    parameter SLOTS_W     = 48,
    // register map widths, fixed
    parameter ALARMS      = 8,
    parameter STATE_W     = 2,
    parameter BP_LIMIT_W  = 16,
    // derived widths
    parameter ROW_COUNT_W = $clog2(ROWS + 1)
) (
    input wire clk,
    input wire rst_n,

    // register bus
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
    output wire                        irq,

    // apply points
    input wire                interval_start,
    input wire [CARRIERS-1:0] mark_valid,
    input wire [CARRIERS-1:0] tx_block_start,

    // carrier state
    input wire [     CARRIERS*STATE_W-1:0] rx_state,
    input wire [             CARRIERS-1:0] tx_running,
    input wire [             CARRIERS-1:0] win_clearing,
    input wire [CARRIERS*`KB_HEADER_W-1:0] rx_header,

    // alarm sources
    input wire [            CARRIERS-1:0] flush,
    input wire [          CARRIERS*2-1:0] flush_cause,
    input wire [            CARRIERS-1:0] lock_event,
    input wire [            CARRIERS-1:0] backpressure,
    input wire [          CARRIERS*2-1:0] client_drop,
    input wire [            CARRIERS-1:0] tx_underrun,
    input wire [CARRIERS*ROW_COUNT_W-1:0] leave_nonzero,

    // receiver in LOCK, for kb_sched
    output wire [CARRIERS-1:0] rx_lock,

    // applied settings
    output wire [             CARRIERS-1:0] rx_enable,
    output wire [             CARRIERS-1:0] skip_off,
    output wire [  CARRIERS*BP_LIMIT_W-1:0] bp_limit,
    output wire [             CARRIERS-1:0] tx_enable,
    output wire [CARRIERS*`KB_WEIGHT_W-1:0] weight,

    // snapshot control and values from kb_stat
    output wire                               snap,
    output wire                               snap_clear,
    input  wire [     CARRIERS*COUNTER_W-1:0] snap_corr_ones,
    input  wire [     CARRIERS*COUNTER_W-1:0] snap_corr_zeros,
    input  wire [     CARRIERS*COUNTER_W-1:0] snap_uncorr,
    input  wire [     CARRIERS*COUNTER_W-1:0] snap_nonzero,
    input  wire [       CARRIERS*SLOTS_W-1:0] snap_slots,
    input  wire [CARRIERS*`KB_APB_DATA_W-1:0] snap_slots_min,
    input  wire [     CARRIERS*COUNTER_W-1:0] snap_blocks,
    input  wire [     CARRIERS*COUNTER_W-1:0] snap_priming,
    input  wire [     CARRIERS*COUNTER_W-1:0] snap_client_drop,
    input  wire [     CARRIERS*COUNTER_W-1:0] snap_tx_underrun,
    input  wire [     CARRIERS*COUNTER_W-1:0] snap_tx_justify,
    input  wire [     CARRIERS*COUNTER_W-1:0] snap_lock_loss
);

  localparam ADDR_W = `KB_APB_ADDR_W;
  localparam DATA_W = `KB_APB_DATA_W;
  localparam STRB_W = DATA_W / 8;
  localparam HEADER_W = `KB_HEADER_W;
  localparam WEIGHT_W = `KB_WEIGHT_W;
  localparam IRQ_W = CARRIERS * ALARMS;
  localparam BLOCK_W = 4;
  localparam RX_CFG_W = 2;
  localparam PENDING_W = 4;
  localparam STATUS_W = STATE_W + 3;

  // global offsets
  localparam [7:0] ID = 8'h00;
  localparam [7:0] PARAM = 8'h04;
  localparam [7:0] CTRL = 8'h08;
  localparam [7:0] IRQ_STATUS = 8'h0C;
  localparam [7:0] IRQ_ENABLE = 8'h10;
  localparam [7:0] ALARM = 8'h14;
  localparam [7:0] INTERVAL = 8'h18;

  // carrier offsets
  localparam [7:0] RX_CFG = 8'h00;
  localparam [7:0] TX_CFG = 8'h04;
  localparam [7:0] WEIGHT = 8'h08;
  localparam [7:0] BP_LIMIT = 8'h0C;
  localparam [7:0] PENDING = 8'h10;
  localparam [7:0] STATUS = 8'h14;
  localparam [7:0] RX_HEADER = 8'h18;
  localparam [7:0] CORR_ONES = 8'h20;
  localparam [7:0] CORR_ZEROS = 8'h24;
  localparam [7:0] UNCORR = 8'h28;
  localparam [7:0] NONZERO = 8'h2C;
  localparam [7:0] SLOTS_LO = 8'h30;
  localparam [7:0] SLOTS_HI = 8'h34;
  localparam [7:0] SLOTS_MIN = 8'h38;
  localparam [7:0] BLOCKS = 8'h3C;
  localparam [7:0] PRIMING = 8'h40;
  localparam [7:0] CLIENT_DROP = 8'h44;
  localparam [7:0] TX_UNDERRUN = 8'h48;
  localparam [7:0] TX_JUSTIFY = 8'h4C;
  localparam [7:0] LOCK_LOSS = 8'h50;

  // fields
  localparam [DATA_W-1:0] ID_VALUE = 32'h4B42_0100;
  localparam [7:0] PARAM_CARRIERS = CARRIERS[7:0];
  localparam [7:0] PARAM_LANES = LANES[7:0];
  localparam [8:0] PARAM_ROWS = ROWS[8:0];
  localparam CTRL_SNAP = 0;
  localparam CTRL_SNAP_CLEAR = 1;
  localparam PENDING_RX_CFG = 0;
  localparam PENDING_TX_CFG = 1;
  localparam PENDING_WEIGHT = 2;
  localparam PENDING_BP_LIMIT = 3;
  localparam RX_CFG_ENABLE = 0;
  localparam RX_CFG_SKIP_OFF = 1;
  localparam [STATE_W-1:0] STATE_LOCK = `KB_RX_LOCK;

  // reset values
  localparam [RX_CFG_W-1:0] RX_CFG_RESET = 2'b00;
  localparam [WEIGHT_W-1:0] WEIGHT_RESET = 8'd1;
  localparam [BP_LIMIT_W-1:0] BP_LIMIT_RESET = 16'd64;

  // bus phases
  wire setup = s_apb_psel & ~s_apb_penable;
  wire access = s_apb_psel & s_apb_penable;
  wire write_access = access & s_apb_pwrite;

  // the address loads in the setup phase and during reset and is never
  // cleared, so a transfer that waits through reset keeps its own address
  reg [ADDR_W-1:0] addr_reg;

  always @(posedge clk) begin
    if (setup || !rst_n) begin
      addr_reg <= s_apb_paddr;
    end
  end

  // address decode
  wire [BLOCK_W-1:0] block = addr_reg[ADDR_W-1:8];
  wire [7:0] offset = {addr_reg[7:2], 2'b00};
  wire aligned = (addr_reg[1:0] == 2'b00);
  wire global_hit = aligned & (block == {BLOCK_W{1'b0}});
  wire [CARRIERS-1:0] carrier_hit;

  genvar c;
  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_hit
      localparam [BLOCK_W-1:0] CARRIER_BLOCK = c + 1;
      assign carrier_hit[c] = aligned & (block == CARRIER_BLOCK);
    end
  endgenerate

  reg global_mapped;
  reg global_writable;
  reg carrier_mapped;
  reg carrier_writable;

  always @(*) begin
    global_mapped   = 1'b0;
    global_writable = 1'b0;
    case (offset)
      ID, PARAM, ALARM, INTERVAL: global_mapped = 1'b1;
      CTRL, IRQ_STATUS, IRQ_ENABLE: begin
        global_mapped   = 1'b1;
        global_writable = 1'b1;
      end
      default: ;
    endcase
  end

  always @(*) begin
    carrier_mapped   = 1'b0;
    carrier_writable = 1'b0;
    case (offset)
      RX_CFG, TX_CFG, WEIGHT, BP_LIMIT: begin
        carrier_mapped   = 1'b1;
        carrier_writable = 1'b1;
      end
      PENDING, STATUS, RX_HEADER, CORR_ONES, CORR_ZEROS, UNCORR, NONZERO, SLOTS_LO, SLOTS_HI,
          SLOTS_MIN, BLOCKS, PRIMING, CLIENT_DROP, TX_UNDERRUN, TX_JUSTIFY, LOCK_LOSS:
      carrier_mapped = 1'b1;
      default: ;
    endcase
  end

  wire any_carrier = |carrier_hit;
  wire mapped = (global_hit & global_mapped) | (any_carrier & carrier_mapped);
  wire writable = (global_hit & global_writable) | (any_carrier & carrier_writable);
  wire bus_error = s_apb_pwrite ? ~writable : ~mapped;

  // byte strobes, of which the upper lanes reach no register with fewer than
  // four carriers
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DATA_W-1:0] byte_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  integer byte_index;

  always @(*) begin
    for (byte_index = 0; byte_index < STRB_W; byte_index = byte_index + 1) begin
      byte_mask[byte_index*8+:8] = {8{s_apb_pstrb[byte_index]}};
    end
  end

  wire global_write = write_access & global_hit;
  wire write_ctrl = global_write & (offset == CTRL);
  wire write_irq_status = global_write & (offset == IRQ_STATUS);
  wire write_irq_enable = global_write & (offset == IRQ_ENABLE);

  // snapshot control
  reg  snap_reg;
  reg  snap_clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_reg       <= 1'b0;
      snap_clear_reg <= 1'b0;
    end else begin
      snap_reg <= write_ctrl & s_apb_pstrb[0] & s_apb_pwdata[CTRL_SNAP];
      if (write_ctrl & s_apb_pstrb[0]) begin
        snap_clear_reg <= s_apb_pwdata[CTRL_SNAP_CLEAR];
      end
    end
  end

  assign snap = snap_reg;
  assign snap_clear = snap_clear_reg;

  // alarm events and levels
  reg [CARRIERS-1:0] backpressure_reg;
  wire [IRQ_W-1:0] alarm_event;
  wire [IRQ_W-1:0] alarm_level;

  always @(posedge clk) begin
    if (!rst_n) begin
      backpressure_reg <= {CARRIERS{1'b0}};
    end else begin
      backpressure_reg <= backpressure;
    end
  end

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_alarm
      wire [1:0] cause = flush_cause[c*2+:2];
      wire [ALARMS-1:0] event_bits;
      wire [ALARMS-1:0] level_bits;

      assign rx_lock[c] = rx_state[c*STATE_W+:STATE_W] == STATE_LOCK;

      assign event_bits[`KB_ALARM_LOL] = flush[c] & (cause == `KB_CAUSE_LOL);
      assign event_bits[`KB_ALARM_RATE] = flush[c] & (cause == `KB_CAUSE_RATE);
      assign event_bits[`KB_ALARM_LINE_STOP] = flush[c] & (cause == `KB_CAUSE_LINE_STOP);
      assign event_bits[`KB_ALARM_BACKPRESSURE] = backpressure[c] & ~backpressure_reg[c];
      assign event_bits[`KB_ALARM_DROP] = |client_drop[c*2+:2];
      assign event_bits[`KB_ALARM_UNDERRUN] = tx_underrun[c];
      assign event_bits[`KB_ALARM_UNCORR] = |leave_nonzero[c*ROW_COUNT_W+:ROW_COUNT_W];
      assign event_bits[`KB_ALARM_LOCK] = lock_event[c];

      assign level_bits[`KB_ALARM_LOL] = rx_enable[c] & ~rx_lock[c];
      assign level_bits[`KB_ALARM_RATE] = event_bits[`KB_ALARM_RATE];
      assign level_bits[`KB_ALARM_LINE_STOP] = event_bits[`KB_ALARM_LINE_STOP];
      assign level_bits[`KB_ALARM_BACKPRESSURE] = backpressure[c];
      assign level_bits[`KB_ALARM_DROP] = event_bits[`KB_ALARM_DROP];
      assign level_bits[`KB_ALARM_UNDERRUN] = tx_underrun[c];
      assign level_bits[`KB_ALARM_UNCORR] = event_bits[`KB_ALARM_UNCORR];
      assign level_bits[`KB_ALARM_LOCK] = rx_lock[c];

      assign alarm_event[c*ALARMS+:ALARMS] = event_bits;
      assign alarm_level[c*ALARMS+:ALARMS] = level_bits;
    end
  endgenerate

  // interrupt status and enable
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg [IRQ_W-1:0] irq_status_next;
  reg [IRQ_W-1:0] irq_enable_next;

  // an alarm event wins over a write of 1 in the same cycle
  always @(*) begin
    irq_status_next = irq_status_reg;
    irq_enable_next = irq_enable_reg;
    if (write_irq_status) begin
      irq_status_next = irq_status_reg & ~(s_apb_pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]);
    end
    irq_status_next = irq_status_next | alarm_event;
    if (write_irq_enable) begin
      irq_enable_next = (irq_enable_reg & ~byte_mask[IRQ_W-1:0]) |
          (s_apb_pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_reg & rst_n;

  // scheduling intervals since reset
  reg [DATA_W-1:0] interval_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      interval_count_reg <= {DATA_W{1'b0}};
    end else if (interval_start) begin
      interval_count_reg <= interval_count_reg + 1'b1;
    end
  end

  // carrier settings
  wire [CARRIERS*PENDING_W-1:0] pending;
  wire [CARRIERS*DATA_W-1:0] carrier_read;

  generate
    for (c = 0; c < CARRIERS; c = c + 1) begin : g_carrier
      wire carrier_write = write_access & carrier_hit[c];
      wire write_rx_cfg = carrier_write & (offset == RX_CFG);
      wire write_tx_cfg = carrier_write & (offset == TX_CFG);
      wire write_weight = carrier_write & (offset == WEIGHT);
      wire write_bp_limit = carrier_write & (offset == BP_LIMIT);
      wire [STATE_W-1:0] state = rx_state[c*STATE_W+:STATE_W];

      reg [RX_CFG_W-1:0] rx_cfg_shadow_reg;
      reg [RX_CFG_W-1:0] rx_cfg_reg;
      reg tx_cfg_shadow_reg;
      reg tx_enable_reg;
      reg [WEIGHT_W-1:0] weight_shadow_reg;
      reg [WEIGHT_W-1:0] weight_reg;
      reg [BP_LIMIT_W-1:0] bp_limit_shadow_reg;
      reg [BP_LIMIT_W-1:0] bp_limit_reg;
      reg [PENDING_W-1:0] pending_reg;

      wire [RX_CFG_W-1:0] rx_cfg_merged = (rx_cfg_shadow_reg & ~byte_mask[RX_CFG_W-1:0]) |
          (s_apb_pwdata[RX_CFG_W-1:0] & byte_mask[RX_CFG_W-1:0]);
      wire tx_cfg_merged = byte_mask[0] ? s_apb_pwdata[0] : tx_cfg_shadow_reg;
      wire [WEIGHT_W-1:0] weight_merged = (weight_shadow_reg & ~byte_mask[WEIGHT_W-1:0]) |
          (s_apb_pwdata[WEIGHT_W-1:0] & byte_mask[WEIGHT_W-1:0]);
      wire [BP_LIMIT_W-1:0] bp_limit_merged = (bp_limit_shadow_reg & ~byte_mask[BP_LIMIT_W-1:0]) |
          (s_apb_pwdata[BP_LIMIT_W-1:0] & byte_mask[BP_LIMIT_W-1:0]);

      // receive settings follow the block boundary only while there is one,
      // elsewhere they take the interval start like the weight
      wire rx_boundary = rx_cfg_reg[RX_CFG_ENABLE] & rx_lock[c];
      wire tx_boundary = tx_enable_reg & tx_running[c];
      wire rx_now = rx_boundary ? mark_valid[c] : interval_start;
      wire tx_now = tx_boundary ? tx_block_start[c] : interval_start;
      wire [PENDING_W-1:0] apply_now = {rx_now, interval_start, tx_now, rx_now};
      wire [PENDING_W-1:0] write_now = {write_bp_limit, write_weight, write_tx_cfg, write_rx_cfg};
      wire [PENDING_W-1:0] take = apply_now & pending_reg;

      // shadows
      always @(posedge clk) begin
        if (!rst_n) begin
          rx_cfg_shadow_reg   <= RX_CFG_RESET;
          tx_cfg_shadow_reg   <= 1'b0;
          weight_shadow_reg   <= WEIGHT_RESET;
          bp_limit_shadow_reg <= BP_LIMIT_RESET;
        end else begin
          if (write_rx_cfg) begin
            rx_cfg_shadow_reg <= rx_cfg_merged;
          end
          if (write_tx_cfg) begin
            tx_cfg_shadow_reg <= tx_cfg_merged;
          end
          if (write_weight) begin
            weight_shadow_reg <= weight_merged;
          end
          if (write_bp_limit) begin
            bp_limit_shadow_reg <= bp_limit_merged;
          end
        end
      end

      // a write in the apply cycle lands in the shadow after the apply has
      // taken the previous shadow value, so it stays pending
      always @(posedge clk) begin
        if (!rst_n) begin
          rx_cfg_reg    <= RX_CFG_RESET;
          tx_enable_reg <= 1'b0;
          weight_reg    <= WEIGHT_RESET;
          bp_limit_reg  <= BP_LIMIT_RESET;
          pending_reg   <= {PENDING_W{1'b0}};
        end else begin
          if (take[PENDING_RX_CFG]) begin
            rx_cfg_reg <= rx_cfg_shadow_reg;
          end
          if (take[PENDING_TX_CFG]) begin
            tx_enable_reg <= tx_cfg_shadow_reg;
          end
          if (take[PENDING_WEIGHT]) begin
            weight_reg <= weight_shadow_reg;
          end
          if (take[PENDING_BP_LIMIT]) begin
            bp_limit_reg <= bp_limit_shadow_reg;
          end
          pending_reg <= write_now | (pending_reg & ~apply_now);
        end
      end

      assign pending[c*PENDING_W+:PENDING_W] = pending_reg;
      assign rx_enable[c] = rx_cfg_reg[RX_CFG_ENABLE];
      assign skip_off[c] = rx_cfg_reg[RX_CFG_SKIP_OFF];
      assign tx_enable[c] = tx_enable_reg;
      assign weight[c*WEIGHT_W+:WEIGHT_W] = weight_reg;
      assign bp_limit[c*BP_LIMIT_W+:BP_LIMIT_W] = bp_limit_reg;

      // read data
      wire [STATUS_W-1:0] status = {win_clearing[c], tx_running[c], rx_boundary, state};
      reg  [2*DATA_W-1:0] slots_wide;
      reg  [  DATA_W-1:0] value;

      always @(*) begin
        slots_wide = {2 * DATA_W{1'b0}};
        slots_wide[SLOTS_W-1:0] = snap_slots[c*SLOTS_W+:SLOTS_W];
        value = {DATA_W{1'b0}};
        case (offset)
          RX_CFG: value[RX_CFG_W-1:0] = rx_cfg_shadow_reg;
          TX_CFG: value[0] = tx_cfg_shadow_reg;
          WEIGHT: value[WEIGHT_W-1:0] = weight_shadow_reg;
          BP_LIMIT: value[BP_LIMIT_W-1:0] = bp_limit_shadow_reg;
          PENDING: value[PENDING_W-1:0] = pending[c*PENDING_W+:PENDING_W];
          STATUS: value[STATUS_W-1:0] = status;
          RX_HEADER: value[HEADER_W-1:0] = rx_header[c*HEADER_W+:HEADER_W];
          CORR_ONES: value[COUNTER_W-1:0] = snap_corr_ones[c*COUNTER_W+:COUNTER_W];
          CORR_ZEROS: value[COUNTER_W-1:0] = snap_corr_zeros[c*COUNTER_W+:COUNTER_W];
          UNCORR: value[COUNTER_W-1:0] = snap_uncorr[c*COUNTER_W+:COUNTER_W];
          NONZERO: value[COUNTER_W-1:0] = snap_nonzero[c*COUNTER_W+:COUNTER_W];
          SLOTS_LO: value = slots_wide[DATA_W-1:0];
          SLOTS_HI: value = slots_wide[2*DATA_W-1:DATA_W];
          SLOTS_MIN: value = snap_slots_min[c*DATA_W+:DATA_W];
          BLOCKS: value[COUNTER_W-1:0] = snap_blocks[c*COUNTER_W+:COUNTER_W];
          PRIMING: value[COUNTER_W-1:0] = snap_priming[c*COUNTER_W+:COUNTER_W];
          CLIENT_DROP: value[COUNTER_W-1:0] = snap_client_drop[c*COUNTER_W+:COUNTER_W];
          TX_UNDERRUN: value[COUNTER_W-1:0] = snap_tx_underrun[c*COUNTER_W+:COUNTER_W];
          TX_JUSTIFY: value[COUNTER_W-1:0] = snap_tx_justify[c*COUNTER_W+:COUNTER_W];
          LOCK_LOSS: value[COUNTER_W-1:0] = snap_lock_loss[c*COUNTER_W+:COUNTER_W];
          default: ;
        endcase
      end

      assign carrier_read[c*DATA_W+:DATA_W] = carrier_hit[c] ? value : {DATA_W{1'b0}};
    end
  endgenerate

  // read data, zero for an unmapped address
  reg [DATA_W-1:0] global_value;
  reg [DATA_W-1:0] read_value;
  integer carrier;

  always @(*) begin
    global_value = {DATA_W{1'b0}};
    case (offset)
      ID: global_value = ID_VALUE;
      PARAM: global_value[24:0] = {PARAM_ROWS, PARAM_LANES, PARAM_CARRIERS};
      CTRL: global_value[CTRL_SNAP_CLEAR] = snap_clear_reg;
      IRQ_STATUS: global_value[IRQ_W-1:0] = irq_status_reg;
      IRQ_ENABLE: global_value[IRQ_W-1:0] = irq_enable_reg;
      ALARM: global_value[IRQ_W-1:0] = alarm_level;
      INTERVAL: global_value = interval_count_reg;
      default: ;
    endcase
  end

  always @(*) begin
    read_value = global_hit ? global_value : {DATA_W{1'b0}};
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      read_value = read_value | carrier_read[carrier*DATA_W+:DATA_W];
    end
  end

  assign s_apb_prdata  = read_value;
  assign s_apb_pready  = rst_n;
  assign s_apb_pslverr = access & bus_error;

  // protection type is not checked
  wire unused_pprot = ^s_apb_pprot;

endmodule
