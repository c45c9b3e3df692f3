// ---------------------------------------------------------------------------
// sk_seq_cov.sv : sequencer cover points of the test plan
// ---------------------------------------------------------------------------
module sk_seq_cov (
    clk,
    rst,
    state,
    job_abort,
    done_valid,
    done_suspect_valid,
    rewind,
    refetch,
    third,
    commit,
    bus_err_valid,
    wf_valid,
    wf_ready,
    stream,
    dr_valid,
    dr_ready
);
  input logic clk;
  input logic rst;
  input logic [2:0] state;
  input logic job_abort;
  input logic done_valid;
  input logic done_suspect_valid;
  input logic rewind;
  input logic refetch;
  input logic third;
  input logic commit;
  input logic bus_err_valid;
  input logic wf_valid;
  input logic wf_ready;
  input logic stream;
  input logic dr_valid;
  input logic dr_ready;

  // ===========================================================================
  // Rewinds since the last commit
  // ===========================================================================
  logic [2:0] rewinds;
  logic       refetched;

  always_ff @(posedge clk) begin
    if (rst || commit) begin
      rewinds   <= '0;
      refetched <= 1'b0;
    end else begin
      if (rewind && rewinds != 3'd7) rewinds <= rewinds + 3'd1;
      if (refetch) refetched <= 1'b1;
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================
  c_retry_first :
  cover property (@(posedge clk) disable iff (rst) rewind && rewinds == 3'd0);

  c_retry_second :
  cover property (@(posedge clk) disable iff (rst) rewind && rewinds == 3'd1);

  c_refetch :
  cover property (@(posedge clk) disable iff (rst) refetch);

  c_refetch_again :
  cover property (@(posedge clk) disable iff (rst) refetch && refetched);

  c_third_failure :
  cover property (@(posedge clk) disable iff (rst) third);

  c_suspect_done :
  cover property (@(posedge clk) disable iff (rst) done_valid && done_suspect_valid);

  c_abort_running :
  cover property (@(posedge clk) disable iff (rst) job_abort && state != 3'd0);

  c_bus_error :
  cover property (@(posedge clk) disable iff (rst) bus_err_valid);

  c_stream_fill :
  cover property (@(posedge clk) disable iff (rst) wf_valid && wf_ready && stream);

  c_drain_stall :
  cover property (@(posedge clk) disable iff (rst) dr_valid && !dr_ready);

endmodule

bind sk_seq sk_seq_cov u_seq_cov (
    .clk               (clk),
    .rst               (rst),
    .state             (state_reg),
    .job_abort         (job_abort),
    .done_valid        (done_valid),
    .done_suspect_valid(done_suspect_valid),
    .rewind            (rewind),
    .refetch           (refetch),
    .third             (third),
    .commit            (pass_commit),
    .bus_err_valid     (bus_err_valid),
    .wf_valid          (wf_valid),
    .wf_ready          (wf_ready),
    .stream            (stream),
    .dr_valid          (dr_valid),
    .dr_ready          (dr_ready)
);
