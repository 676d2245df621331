// The cover points probe RTL signals that the flat netlist no longer holds, so the
// gate-level runs take this empty module in their place.
module ery_tb_cover;
endmodule
