// Event emitter as the record job queue sees it
module tce_ingress_events_eqy
  import tce_pkg::*;
  import tce_ingress_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          open_valid,
    input  slot_bind_t                    open_bind,
    input  logic                          start_valid,
    input  logic                          start_bank,
    input  sym_t                          start_sym,
    input  logic                          result_a_valid,
    input  sym_result_t                   result_a,
    input  logic                          result_b_valid,
    input  sym_result_t                   result_b,
    input  logic        [    NUM_CTX-1:0] ctx_flush,
    input  logic        [            5:0] job_free,
    output logic                          track_bank,
    output logic                          job_valid,
    output rec_job_t                      job_taken,
    output logic        [EVENT_BANKS-1:0] flush_valid,
    output rec_job_t    [EVENT_BANKS-1:0] flush_job,
    output logic                          sym_event_valid,
    output sym_event_t                    sym_event,
    output logic        [    NUM_CTX-1:0] busy
);

  rec_job_t job;

  tce_ingress_events u_events (
      .clk            (clk),
      .rst_n          (rst_n),
      .open_valid     (open_valid),
      .open_bind      (open_bind),
      .start_valid    (start_valid),
      .start_bank     (start_bank),
      .start_sym      (start_sym),
      .result_a_valid (result_a_valid),
      .result_a       (result_a),
      .result_b_valid (result_b_valid),
      .result_b       (result_b),
      .ctx_flush      (ctx_flush),
      .track_bank     (track_bank),
      .job_free       (job_free),
      .job_valid      (job_valid),
      .job            (job),
      .flush_valid    (flush_valid),
      .flush_job      (flush_job),
      .sym_event_valid(sym_event_valid),
      .sym_event      (sym_event),
      .busy           (busy)
  );

  // The queue stores a pushed job only with its valid bit
  assign job_taken = job_valid ? job : '0;

endmodule
