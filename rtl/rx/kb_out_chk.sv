module kb_out_chk #(
    parameter ROWS     = 510,
    parameter ROW_W    = 9,
    parameter SLOT_W   = 3,
    parameter CLIENT_W = 256,
    parameter TIMERS   = 7,
    parameter LEVEL_W  = 7,
    parameter WORDS    = 64,
    parameter NUM      = 19,
    parameter DEN      = 10,
    parameter LEAD     = 28
) (
    input wire                clk,
    input wire                rst_n,
    input wire                flush,
    input wire                mark_valid,
    input wire                timer_full,
    input wire                guard_valid,
    input wire [  SLOT_W-1:0] guard_slot,
    input wire [   ROW_W-1:0] guard_row,
    input wire                ret_valid,
    input wire [  SLOT_W-1:0] ret_slot,
    input wire [   ROW_W-1:0] ret_row,
    input wire [CLIENT_W-1:0] m_axis_tdata,
    input wire                m_axis_tvalid,
    input wire                m_axis_tready,
    input wire                m_axis_tlast,
    input wire                m_axis_tuser,
    input wire [ LEVEL_W-1:0] buffer_level,
    input wire                buffer_drop,
    input wire [         2:0] buffer_waiting,
    input wire                buffer_admit,
    input wire [CLIENT_W+1:0] buffer_head,
    input wire                buffer_push0_taken,
    input wire                buffer_push1_enter,
    input wire                word0_valid,
    input wire                word0_last,
    input wire                word1_valid,
    input wire                word1_last,
    input wire                block_delivered
);

  localparam LAST_ROW_VALUE = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_VALUE[ROW_W-1:0];
  localparam CYCLE_W = 16;

  default clocking cb @(posedge clk);
  endclocking

  // geometry
  initial begin
    whole_words :
    assert ((ROWS * (ROWS - 32) - 68) % CLIENT_W == 0)
    else $error("kb_out: a block must hold whole client words");
    header_in_row0 :
    assert (ROWS - 32 > 68)
    else $error("kb_out: the marker and header must fit in the information columns of row 0");
    retire_step :
    assert (DEN <= NUM && NUM < 2 * DEN)
    else $error("kb_out: rows must be read one or two cycles apart");
  end

  // client stream
  tvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  word_held_until_taken :
  assert property (disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=>
                   m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("kb_out: client word withdrawn or changed before it was taken");

  tuser_only_on_closing_word :
  assert property (disable iff (!rst_n) m_axis_tvalid && m_axis_tuser |->
                   m_axis_tlast && m_axis_tdata == '0);

  buffer_within_limit :
  assert property (disable iff (!rst_n) buffer_level <= WORDS);

  drop_only_when_full :
  assert property (disable iff (!rst_n) buffer_drop |-> buffer_level == WORDS)
  else $error("kb_out: client word dropped with %0d words buffered", buffer_level);

  // the judged word and at most two held behind it
  hold_stage_within_limit :
  assert property (disable iff (!rst_n) buffer_waiting <= 3'd3)
  else $error("kb_out: %0d client words waiting to be judged", buffer_waiting);

  // closing word of a flushed packet
  wire head_last = buffer_head[CLIENT_W];
  wire head_user = buffer_head[CLIENT_W+1];
  reg  packet_open_reg;
  reg  close_owed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      packet_open_reg <= 1'b0;
      close_owed_reg  <= 1'b0;
    end else begin
      if (buffer_admit) begin
        packet_open_reg <= !head_last;
      end
      if (flush) begin
        close_owed_reg <= packet_open_reg;
      end else if (buffer_admit) begin
        close_owed_reg <= 1'b0;
      end
    end
  end

  nothing_admitted_in_flush :
  assert property (disable iff (!rst_n) flush |-> !buffer_admit);

  closing_word_first_after_flush :
  assert property (disable iff (!rst_n) close_owed_reg && buffer_admit |-> head_user && head_last)
  else $error("kb_out: a word entered the client buffer ahead of the closing word");

  closing_word_only_when_owed :
  assert property (disable iff (!rst_n) buffer_admit && head_user |-> close_owed_reg)
  else $error("kb_out: closing word with no open packet to close");

  closing_word_never_dropped :
  assert property (disable iff (!rst_n) buffer_drop |-> !head_user)
  else $error("kb_out: closing word dropped");

  // the hold stage takes the word of port 1 behind that of port 0 only
  second_word_behind_first :
  assert property (disable iff (!rst_n) buffer_push1_enter |-> buffer_push0_taken)
  else $error("kb_out: word of port 1 entered without the word of port 0");

  // delivered blocks, counted from the judgment of the last word or its loss behind a closing word
  wire last_word_judged = (buffer_admit || buffer_drop) && head_last && !head_user;
  wire last_word_lost = close_owed_reg && !flush &&
      ((word0_valid && word0_last) || (word1_valid && word1_last));
  reg block_owed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      block_owed_reg <= 1'b0;
    end else begin
      block_owed_reg <= last_word_judged || last_word_lost;
    end
  end

  block_counted_after_last_word :
  assert property (disable iff (!rst_n) block_delivered == block_owed_reg)
  else $error("kb_out: block counted with no last word judged or lost, or not counted");

  // timers
  timer_queue_never_full_on_arm :
  assert property (disable iff (!rst_n) mark_valid |-> !timer_full)
  else $error("kb_out: more than %0d blocks armed", TIMERS);

  // retirement reads: rows in order, row r at floor(NUM r / DEN) after row 0
  reg               reading_reg;
  reg [  ROW_W-1:0] last_row_reg;
  reg [ SLOT_W-1:0] slot_reg;
  reg [CYCLE_W-1:0] since_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      reading_reg  <= 1'b0;
      last_row_reg <= LAST_ROW;
      slot_reg     <= '0;
      since_reg    <= '0;
    end else begin
      since_reg <= since_reg + 1'b1;
      if (ret_valid) begin
        reading_reg  <= ret_row != LAST_ROW;
        last_row_reg <= ret_row;
        slot_reg     <= ret_slot;
        if (ret_row == '0) begin
          since_reg <= 1;
        end
      end
    end
  end

  reads_in_row_order :
  assert property (disable iff (!rst_n) ret_valid |->
                   (reading_reg ? ret_row == last_row_reg + 1'b1 && ret_slot == slot_reg :
                                  ret_row == '0))
  else $error("kb_out: read of row %0d after row %0d", ret_row, last_row_reg);

  reads_on_schedule :
  assert property (disable iff (!rst_n) ret_valid && ret_row != '0 |->
                   DEN * since_reg <= NUM * ret_row && NUM * ret_row < DEN * (since_reg + 1))
  else $error("kb_out: row %0d read %0d cycles after row 0", ret_row, since_reg);

  no_read_after_flush :
  assert property (disable iff (!rst_n) flush |=> !ret_valid && !guard_valid);

  // every read repeats the guard strobe of its row exactly LEAD cycles later
  reg [LEAD-1:0] strobe_valid_reg;
  reg [SLOT_W-1:0] strobe_slot_reg[LEAD];
  reg [ROW_W-1:0] strobe_row_reg[LEAD];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      strobe_valid_reg <= '0;
    end else begin
      strobe_valid_reg <= {strobe_valid_reg[LEAD-2:0], guard_valid};
    end
    strobe_slot_reg[0] <= guard_slot;
    strobe_row_reg[0]  <= guard_row;
    for (int stage = 1; stage < LEAD; stage++) begin
      strobe_slot_reg[stage] <= strobe_slot_reg[stage-1];
      strobe_row_reg[stage]  <= strobe_row_reg[stage-1];
    end
  end

  reads_follow_guard :
  assert property (disable iff (!rst_n) ret_valid == strobe_valid_reg[LEAD-1] &&
                   (!ret_valid || (ret_slot == strobe_slot_reg[LEAD-1] &&
                                   ret_row == strobe_row_reg[LEAD-1])))
  else
    $error("kb_out: read of slot %0d row %0d does not follow its guard strobe", ret_slot, ret_row);

endmodule

bind kb_out kb_out_chk #(
    .ROWS    (ROWS),
    .ROW_W   (ROW_W),
    .SLOT_W  (SLOT_W),
    .CLIENT_W(CLIENT_W),
    .TIMERS  (TIMERS),
    .LEVEL_W ($clog2(BUFFER_WORDS + 1)),
    .WORDS   (BUFFER_WORDS),
    .NUM     (NUM),
    .DEN     (DEN),
    .LEAD    (LEAD)
) u_kb_out_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .flush             (flush),
    .mark_valid        (mark_valid),
    .timer_full        (timer_full),
    .guard_valid       (guard_valid),
    .guard_slot        (guard_slot),
    .guard_row         (guard_row),
    .ret_valid         (ret_valid),
    .ret_slot          (ret_slot),
    .ret_row           (ret_row),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tlast      (m_axis_tlast),
    .m_axis_tuser      (m_axis_tuser),
    .buffer_level      (u_buffer.level_reg),
    .buffer_drop       (u_buffer.drop),
    .buffer_waiting    (u_buffer.total),
    .buffer_admit      (u_buffer.admit),
    .buffer_head       (u_buffer.head),
    .buffer_push0_taken(u_buffer.push0_taken),
    .buffer_push1_enter(u_buffer.push1_enter),
    .word0_valid       (word0_valid),
    .word0_last        (word0_last),
    .word1_valid       (word1_valid),
    .word1_last        (word1_last),
    .block_delivered   (block_delivered)
);
