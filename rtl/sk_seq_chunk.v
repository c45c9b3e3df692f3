// ---------------------------------------------------------------------------
// sk_seq_chunk.v : sparse chunk commands to the list walkers
// ---------------------------------------------------------------------------
module sk_seq_chunk (
    clk,
    rst,
    start,
    rewind,
    halt,
    cfg_cb,
    walk_ptr,
    rd_ptr,
    rd_ntiles,
    rd_wt_seq,
    wt_rel_seq,
    wt_done_seq,
    vf_near,
    commit_ptr,
    v_rel_seq,
    busy,
    lost_hold,
    lost,
    lost_pass,
    sw_valid,
    sw_ready,
    sw_first,
    sw_last,
    sw_chunk,
    sw_ntiles,
    sw_v_half,
    sw_acc_half,
    sw_pass,
    sw_tag,
    sw_done,
    sw_done_tag
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RING_AW = SK_PASS_W;
  localparam integer PTR_W = RING_AW + 1;
  localparam integer SEQ_W = 2;

  input wire clk;
  input wire rst;
  input wire start;
  input wire rewind;
  input wire halt;
  input wire [SK_CB_W-1:0] cfg_cb;
  input wire [PTR_W-1:0] walk_ptr;
  output wire [RING_AW-1:0] rd_ptr;
  input wire [2:0] rd_ntiles;
  input wire [SEQ_W-1:0] rd_wt_seq;
  input wire [SEQ_W-1:0] wt_rel_seq;
  input wire [SEQ_W-1:0] wt_done_seq;
  input wire vf_near;
  input wire [PTR_W-1:0] commit_ptr;
  output wire [SEQ_W-1:0] v_rel_seq;
  output wire busy;
  input wire lost_hold;
  output wire lost;
  output wire [RING_AW-1:0] lost_pass;
  output wire sw_valid;
  input wire sw_ready;
  output wire sw_first;
  output wire sw_last;
  output wire [SK_CHUNK_W-1:0] sw_chunk;
  output wire [2:0] sw_ntiles;
  output wire sw_v_half;
  output wire sw_acc_half;
  output wire [SK_PASS_W-1:0] sw_pass;
  output wire sw_tag;
  input wire sw_done;
  input wire sw_done_tag;

  // =========================================================================
  // Chunk walk
  // =========================================================================
  // Chunk j of a pass holds cbs 8 j to 8 j + 7, the chunk of a list entry
  // being cb >> 3, so the last chunk of a pass is (CB - 1) >> 3.
  reg [PTR_W-1:0] load_ptr_reg;
  reg cur_valid_reg;
  reg [PTR_W-1:0] cur_pass_reg;
  reg [SK_CHUNK_W-1:0] cur_chunk_reg;
  reg [2:0] cur_ntiles_reg;
  reg [SEQ_W-1:0] cur_wt_seq_reg;
  reg [SEQ_W-1:0] cur_vseq_reg;
  reg [1:0] open_reg;
  reg [SK_PASS_W-1:0] old_pass_reg;
  reg [SK_PASS_W-1:0] young_pass_reg;
  reg [SEQ_W-1:0] v_rel_reg;
  reg [SEQ_W-1:0] v_near_seq_reg;
  reg [SK_DONE_BOUND_W-1:0] age_reg;
  reg tag_reg;
  reg held_reg;
  reg owe_reg;
  reg [SK_PASS_W-1:0] owe_pass_reg;

  reg sw_valid_reg;
  reg sw_first_reg;
  reg sw_last_reg;
  reg [SK_CHUNK_W-1:0] sw_chunk_reg;
  reg [2:0] sw_ntiles_reg;
  reg sw_v_half_reg;
  reg sw_acc_half_reg;
  reg [SK_PASS_W-1:0] sw_pass_reg;

  // CB is 256 at most, so bit 8 of the last cb is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SK_CB_W-1:0] cb_last = cfg_cb - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SK_CHUNK_W-1:0] last_chunk = cb_last[3+:SK_CHUNK_W];
  wire cur_last = (cur_chunk_reg == last_chunk);

  wire pass_ready = (load_ptr_reg != walk_ptr);
  wire sw_accept = sw_valid_reg & sw_ready;

  // Up to two commands are open, the one the walkers run and the one waiting
  // behind it, and the bound runs on the older. Every command taken carries
  // the tag in tag_reg, which toggles per command, and its done returns it.
  // A done with the other tag ends the younger command of two, so the older
  // was dropped. With one open it is stale, and the open command is held,
  // answered by its next done whatever the tag. Either case is one loss of
  // the older command, and so is the bound, which ends every open command.
  // A loss waits while another progress report takes the log in the same
  // cycle.
  wire open_any = (open_reg != 2'd0);
  wire open_one = (open_reg == 2'd1);
  wire age_end = (age_reg == SK_DONE_BOUND[SK_DONE_BOUND_W-1:0] - 1'b1);
  wire done_now = open_any & sw_done;
  wire oldest_tag = tag_reg ^ open_one;
  wire wrong = done_now & (sw_done_tag != oldest_tag) & ~held_reg;
  wire late = open_any & ~sw_done & age_end;
  wire detect = wrong | late;
  wire lost_now = (detect | owe_reg) & ~lost_hold;

  // Commands closed in this cycle: every open one at the bound or at a
  // wrong done of the younger, none at a stale done, else one per done
  reg [1:0] close;

  always @(*) begin
    if (late | (wrong & ~open_one)) close = open_reg;
    else if (wrong) close = 2'd0;
    else close = {1'b0, done_now};
  end

  wire [1:0] remain = open_reg - close;

  // =========================================================================
  // Command decision
  // =========================================================================
  // Halves are used in sequence order, so a sequence number can be used when
  // it lies between the oldest unreleased one and the last one filled.
  wire [SEQ_W-1:0] wt_ahead = cur_wt_seq_reg - wt_rel_seq;
  wire [SEQ_W-1:0] wt_filled = wt_done_seq - wt_rel_seq;
  wire [SEQ_W-1:0] v_ahead = cur_vseq_reg - v_rel_reg;
  wire [SEQ_W-1:0] v_filled = v_near_seq_reg - v_rel_reg;
  wire [PTR_W-1:0] acc_ahead = cur_pass_reg - commit_ptr;

  wire wt_ready = (wt_ahead < wt_filled);
  wire v_ready = (v_ahead < v_filled);
  wire acc_ready = (acc_ahead < 2);

  wire raise = ~halt & cur_valid_reg & ~sw_valid_reg & (open_reg != 2'd2) & ~held_reg & ~owe_reg &
      wt_ready & v_ready & acc_ready;
  wire load = ~halt & ~cur_valid_reg & pass_ready;

  assign rd_ptr = load_ptr_reg[RING_AW-1:0];

  // A rewind restarts at the commit point with the V sequence restarted, as
  // the V fills do. Recovery waits until no chunk is open, so no done is
  // lost here.
  always @(posedge clk) begin
    if (rst | start | rewind) begin
      load_ptr_reg  <= rewind ? commit_ptr : {PTR_W{1'b0}};
      cur_valid_reg <= 1'b0;
      cur_vseq_reg  <= {SEQ_W{1'b0}};
    end else begin
      if (load) begin
        load_ptr_reg  <= load_ptr_reg + 1'b1;
        cur_valid_reg <= 1'b1;
      end else if (raise) begin
        cur_vseq_reg <= cur_vseq_reg + 1'b1;
        if (cur_last) cur_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      cur_pass_reg   <= load_ptr_reg;
      cur_chunk_reg  <= {SK_CHUNK_W{1'b0}};
      cur_ntiles_reg <= rd_ntiles;
      cur_wt_seq_reg <= rd_wt_seq;
    end else if (raise) begin
      cur_chunk_reg <= cur_chunk_reg + 1'b1;
    end
  end

  // =========================================================================
  // Command, its answer and the V release
  // =========================================================================
  // A V half is released by the done of the chunk that reads it. The next
  // fill into it is taken two cycles later at the earliest, so its first
  // write comes SK_VF_WR_LAT + 2 cycles after the done, after the last V
  // read of the chunk's last block. A halt withdraws a command not yet
  // taken, because a rewind or the job end follows every halt.
  always @(posedge clk) begin
    if (rst | start | rewind) begin
      sw_valid_reg   <= 1'b0;
      open_reg       <= 2'd0;
      v_rel_reg      <= {SEQ_W{1'b0}};
      v_near_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      if (raise) sw_valid_reg <= 1'b1;
      else if (sw_ready | halt) sw_valid_reg <= 1'b0;

      open_reg  <= remain + {1'b0, sw_accept};

      v_rel_reg <= v_rel_reg + close;
      if (vf_near) v_near_seq_reg <= v_near_seq_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (raise) begin
      sw_first_reg    <= (cur_chunk_reg == {SK_CHUNK_W{1'b0}});
      sw_last_reg     <= cur_last;
      sw_chunk_reg    <= cur_chunk_reg;
      sw_ntiles_reg   <= cur_ntiles_reg;
      sw_v_half_reg   <= cur_vseq_reg[0];
      sw_acc_half_reg <= cur_pass_reg[0];
      sw_pass_reg     <= cur_pass_reg[RING_AW-1:0];
    end
  end

  always @(posedge clk) begin
    if (sw_accept & (remain == 2'd0)) begin
      old_pass_reg <= sw_pass_reg;
    end else if ((close == 2'd1) & (remain == 2'd1)) begin
      old_pass_reg <= young_pass_reg;
    end
    if (sw_accept) begin
      young_pass_reg <= sw_pass_reg;
    end
  end

  always @(posedge clk) begin
    if (rst | start | rewind | ~open_any | detect | (close != 2'd0)) begin
      age_reg <= {SK_DONE_BOUND_W{1'b0}};
    end else if (~age_end) begin
      age_reg <= age_reg + 1'b1;
    end
  end

  // Command tag and loss state. The tag is not restarted by a rewind or a
  // job start, so a done that arrives after either cannot carry the tag of
  // the first command that follows.
  always @(posedge clk) begin
    if (rst) begin
      tag_reg <= 1'b0;
    end else if (sw_accept) begin
      tag_reg <= ~tag_reg;
    end
  end

  always @(posedge clk) begin
    if (rst | start | rewind) begin
      held_reg <= 1'b0;
      owe_reg  <= 1'b0;
    end else begin
      if (wrong & open_one) held_reg <= 1'b1;
      else if (remain == 2'd0) held_reg <= 1'b0;
      owe_reg <= (detect | owe_reg) & lost_hold;
    end
  end

  always @(posedge clk) begin
    if (detect & ~owe_reg) owe_pass_reg <= old_pass_reg;
  end

  assign sw_valid    = sw_valid_reg;
  assign sw_first    = sw_first_reg;
  assign sw_last     = sw_last_reg;
  assign sw_chunk    = sw_chunk_reg;
  assign sw_ntiles   = sw_ntiles_reg;
  assign sw_v_half   = sw_v_half_reg;
  assign sw_acc_half = sw_acc_half_reg;
  assign sw_pass     = sw_pass_reg;
  assign sw_tag      = tag_reg;

  assign v_rel_seq   = v_rel_reg;
  assign busy        = sw_valid_reg | open_any | owe_reg;
  assign lost        = lost_now;
  assign lost_pass   = owe_reg ? owe_pass_reg : old_pass_reg;

endmodule
