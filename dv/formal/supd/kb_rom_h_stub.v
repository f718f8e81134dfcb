// stand-in for the column table in the proof: the proof counts writes and never reads a
// delta, and the 1,024-entry table would only slow the solver
module kb_rom_h (
    input  wire [ 9:0] addr,
    output wire [31:0] data
);

  assign data = {22'd0, addr};

endmodule
