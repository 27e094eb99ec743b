// RAM array as a black box for equivalence runs

(* blackbox *)
module krk_ram_array_eqy (
    input  logic         clk_i,
    input  logic         write_i,
    input  logic [  7:0] addr_i,
    input  logic [255:0] wdata_i,
    output logic [255:0] word_o
);
endmodule
