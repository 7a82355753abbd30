// Stands in for kk_rd_ring in the readout proofs. Its outputs are cut to free values by the
// proof script, and the harness constrains them where a setting needs it.
module kk_rd_ring
  import kk_pkg::*;
#(
    parameter int unsigned READS = 3
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       clk_i,
    input  logic                       rst_vote_ni,
    input  logic                       write_i,
    input  kk_ring_index_t             write_index_i,
    input  kk_word_t                   write_data_i,
    input  kk_ring_index_t [READS-1:0] read_index_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output kk_word_t       [READS-1:0] read_data_o,
    output logic           [READS-1:0] read_error_o,
    output logic           [READS-1:0] read_double_o
);

endmodule
