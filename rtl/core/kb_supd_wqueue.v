module kb_supd_wqueue #(
    parameter WIDTH   = 44,
    parameter DEPTH   = 4,
    parameter PTR_W   = 2,
    parameter SOURCES = 8,
    parameter KEY_W   = 8
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // valid sources are appended in source order
    input wire [      SOURCES-1:0] push_valid,
    input wire [SOURCES*WIDTH-1:0] push_data,

    // the head leaves in every cycle it is valid
    output wire             out_valid,
    output wire [WIDTH-1:0] out_data,
    output wire [  PTR_W:0] used,

    // a queued entry whose low KEY_W bits match the key
    input  wire [KEY_W-1:0] probe_key,
    output reg              probe_hit
);

  localparam RANK_W = $clog2(SOURCES + 1);

  reg [         DEPTH-1:0] entry_valid_reg;
  reg [   DEPTH*WIDTH-1:0] entry_data_reg;
  reg [         PTR_W-1:0] write_ptr_reg;
  reg [         PTR_W-1:0] read_ptr_reg;

  // rank of each valid source
  reg [SOURCES*RANK_W-1:0] rank;
  reg [        RANK_W-1:0] push_count;

  always @(*) begin : rank_logic
    integer source;
    push_count = {RANK_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      rank[source*RANK_W+:RANK_W] = push_count;
      push_count = push_count + {{(RANK_W - 1) {1'b0}}, push_valid[source]};
    end
  end

  assign out_valid = entry_valid_reg[read_ptr_reg] && !clear;
  assign out_data  = entry_data_reg[read_ptr_reg*WIDTH+:WIDTH];

  always @(posedge clk) begin : entry_update
    integer entry;
    integer source;
    reg [PTR_W-1:0] offset;
    if (!rst_n || clear) begin
      entry_valid_reg <= {DEPTH{1'b0}};
      write_ptr_reg   <= {PTR_W{1'b0}};
      read_ptr_reg    <= {PTR_W{1'b0}};
    end else begin
      if (entry_valid_reg[read_ptr_reg]) begin
        entry_valid_reg[read_ptr_reg] <= 1'b0;
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        offset = entry[PTR_W-1:0] - write_ptr_reg;
        for (source = 0; source < SOURCES; source = source + 1) begin
          if (push_valid[source] && (rank[source*RANK_W+:RANK_W] == {{(RANK_W - PTR_W) {1'b0}}, offset})) begin
            entry_valid_reg[entry] <= 1'b1;
          end
        end
      end
      write_ptr_reg <= write_ptr_reg + push_count[PTR_W-1:0];
    end
  end

  always @(posedge clk) begin : entry_write
    integer entry;
    integer source;
    reg [PTR_W-1:0] offset;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      offset = entry[PTR_W-1:0] - write_ptr_reg;
      for (source = 0; source < SOURCES; source = source + 1) begin
        if (push_valid[source] && (rank[source*RANK_W+:RANK_W] == {{(RANK_W - PTR_W) {1'b0}}, offset})) begin
          entry_data_reg[entry*WIDTH+:WIDTH] <= push_data[source*WIDTH+:WIDTH];
        end
      end
    end
  end

  // occupancy and key match
  reg [PTR_W:0] valid_count;

  always @(*) begin : count_logic
    integer entry;
    valid_count = {(PTR_W + 1) {1'b0}};
    probe_hit   = 1'b0;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      valid_count = valid_count + {{PTR_W{1'b0}}, entry_valid_reg[entry]};
      if (entry_valid_reg[entry] && (entry_data_reg[entry*WIDTH+:KEY_W] == probe_key)) begin
        probe_hit = 1'b1;
      end
    end
  end

  assign used = valid_count;

endmodule
