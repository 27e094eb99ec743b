// Integrator context for equivalence runs

module krk_integrator_context_eqy
  import krk_pkg::*;
  import krk_integrator_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              sample_valid_i,
    input  logic                              sample_taint_i,
    input  open_time_t                        tag_time_i,
    input  epoch_t                            tag_epoch_i,
    input  logic                              tag_jump_i,
    input  logic                              retire_check_i,
    input  deadline_t                         load_time_i,
    input  logic signed     [      MIX_W-1:0] mult_i_i,
    input  logic signed     [      MIX_W-1:0] mult_q_i,
    input  logic                              book_i,
    input  window_t                           window_i,
    output context_status_t                   status_o,
    output logic                              retire_run_o,
    output logic                              retire_book_o,
    input  logic                              head_i,
    input  logic                              pop_i,
    output logic                              done_o,
    output logic                              ending_o,
    output window_meta_t                      meta_o,
    output logic signed     [      ACC_W-1:0] acc_i_o,
    output logic signed     [      ACC_W-1:0] acc_q_o,
    input  logic                              stream_slot_i,
    input  logic                              first_slot_i,
    output logic                              stream_read_o,
    output logic            [WORD_ADDR_W-1:0] stream_addr_o,
    output logic                              first_read_o,
    output logic            [WORD_ADDR_W-1:0] first_addr_o,
    input  logic                              stream_return_i,
    input  logic                              first_return_i,
    input  logic            [     WORD_W-1:0] rdata_i
);

  // Hold the context in reset in the first cycle, so that both designs start
  // from their reset state rather than from any state
  logic started_q = 1'b0;
  logic context_rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign context_rst_n = rst_ni && started_q;

  // Register the outputs that show the slot valid bits. Otherwise each valid
  // bit is also a port net, which eqy matches and cuts, and the proof of the
  // sync flags would see the valid bits as free inputs.
  context_status_t status;
  logic retire_run;
  logic retire_book;

  always_ff @(posedge clk_i) begin
    status_o <= status;
    retire_run_o <= retire_run;
    retire_book_o <= retire_book;
  end

  krk_integrator_context u_context (
      .clk_i          (clk_i),
      .rst_ni         (context_rst_n),
      .sample_valid_i (sample_valid_i),
      .sample_taint_i (sample_taint_i),
      .tag_time_i     (tag_time_i),
      .tag_epoch_i    (tag_epoch_i),
      .tag_jump_i     (tag_jump_i),
      .retire_check_i (retire_check_i),
      .load_time_i    (load_time_i),
      .mult_i_i       (mult_i_i),
      .mult_q_i       (mult_q_i),
      .book_i         (book_i),
      .window_i       (window_i),
      .status_o       (status),
      .retire_run_o   (retire_run),
      .retire_book_o  (retire_book),
      .head_i         (head_i),
      .pop_i          (pop_i),
      .done_o         (done_o),
      .ending_o       (ending_o),
      .meta_o         (meta_o),
      .acc_i_o        (acc_i_o),
      .acc_q_o        (acc_q_o),
      .stream_slot_i  (stream_slot_i),
      .first_slot_i   (first_slot_i),
      .stream_read_o  (stream_read_o),
      .stream_addr_o  (stream_addr_o),
      .first_read_o   (first_read_o),
      .first_addr_o   (first_addr_o),
      .stream_return_i(stream_return_i),
      .first_return_i (first_return_i),
      .rdata_i        (rdata_i)
  );

endmodule
