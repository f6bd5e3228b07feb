// Pilot PRBS checkers of one output

module imt_crx_pilot_sync (
    input wire clk,
    input wire rst_n,

    input wire       sync_run,
    input wire       sync_clear,
    input wire [1:0] pilot_corner,
    input wire       pilot_ok,

    output wire       locked_next,
    output wire       lock_poly,
    output wire [1:0] lock_rot,
    output wire [6:0] lock_gen,
    output wire [1:0] lock_pred
);

  `include "imt_crx_params.vh"
  `include "imt_crx_pilot.vh"

  localparam [2:0] FILL_FULL = PIL_FILL[2:0];
  localparam [PIL_RUN_W-1:0] RUN_LOCK = CRX_SYNC_PILOTS[PIL_RUN_W-1:0];

  // Checker states
  reg     [CRX_PRBS_W-1:0] chk_reg     [0:PIL_HYP-1];
  reg     [           2:0] chk_fill    [0:PIL_HYP-1];
  reg     [ PIL_RUN_W-1:0] chk_run     [0:PIL_HYP-1];

  // Lock, winning hypothesis and its generator
  reg                      locked;
  reg     [ PIL_HYP_W-1:0] hyp;
  reg     [CRX_PRBS_W-1:0] gen;

  // Check every hypothesis
  reg     [CRX_PRBS_W-1:0] chk_reg_next[0:PIL_HYP-1];
  reg     [ PIL_RUN_W-1:0] chk_run_next[0:PIL_HYP-1];
  reg     [           1:0] chk_pred    [0:PIL_HYP-1];
  reg     [   PIL_HYP-1:0] chk_hit;

  integer                  h;
  reg     [           1:0] corner_back;
  reg     [           1:0] bits_back;
  reg                      chk_correct;

  always @(*) begin
    for (h = 0; h < PIL_HYP; h = h + 1) begin
      corner_back = pilot_corner - h[1:0];
      bits_back   = {corner_back[0] ^ corner_back[1], corner_back[1]};
      if (h >= PIL_HYP / 2) begin
        chk_pred[h] = {chk_reg[h][2] ^ chk_reg[h][6], chk_reg[h][1] ^ chk_reg[h][5]};
      end else begin
        chk_pred[h] = {chk_reg[h][5] ^ chk_reg[h][6], chk_reg[h][4] ^ chk_reg[h][5]};
      end
      chk_correct = pilot_ok && chk_fill[h] == FILL_FULL && bits_back == chk_pred[h];
      chk_reg_next[h] = {chk_reg[h][4:0], bits_back};
      chk_run_next[h] = chk_correct ? chk_run[h] + 1'b1 : {PIL_RUN_W{1'b0}};
      chk_hit[h] = chk_run_next[h] == RUN_LOCK;
    end
  end

  // Pick the lowest winning hypothesis
  reg [PIL_HYP_W-1:0] hit_hyp;

  integer i;
  always @(*) begin
    hit_hyp = {PIL_HYP_W{1'b0}};
    for (i = PIL_HYP - 1; i >= 0; i = i - 1) begin
      if (chk_hit[i]) begin
        hit_hyp = i[PIL_HYP_W-1:0];
      end
    end
  end

  // Advance the generator of a locked output
  wire gen_poly = hyp[2];
  wire [1:0] gen_pred = gen_poly ? {gen[2] ^ gen[6], gen[1] ^ gen[5]} :
      {gen[5] ^ gen[6], gen[4] ^ gen[5]};
  wire lock_hit = sync_run && !locked && |chk_hit;

  // Keep checking a locked output while it waits for the other, and drop its
  // lock on a miss, so that a step during the wait cannot reach the tracker
  wire [1:0] held_corner = pilot_corner - hyp[1:0];
  wire [1:0] held_bits = {held_corner[0] ^ held_corner[1], held_corner[1]};
  wire held_miss = locked && (!pilot_ok || held_bits != gen_pred);

  assign locked_next = (locked && !held_miss) || lock_hit;
  assign lock_poly   = locked ? hyp[2] : hit_hyp[2];
  assign lock_rot    = locked ? hyp[1:0] : hit_hyp[1:0];
  assign lock_pred   = locked ? gen_pred : chk_pred[hit_hyp];
  assign lock_gen    = locked ? {gen[4:0], gen_pred} : chk_reg_next[hit_hyp];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked <= 1'b0;
      hyp    <= {PIL_HYP_W{1'b0}};
      gen    <= {CRX_PRBS_W{1'b0}};
    end else if (sync_clear) begin
      locked <= 1'b0;
      hyp    <= {PIL_HYP_W{1'b0}};
      gen    <= {CRX_PRBS_W{1'b0}};
    end else if (sync_run && locked_next) begin
      locked <= 1'b1;
      hyp    <= {lock_poly, lock_rot};
      gen    <= lock_gen;
    end else if (sync_run && held_miss) begin
      locked <= 1'b0;
      hyp    <= {PIL_HYP_W{1'b0}};
      gen    <= {CRX_PRBS_W{1'b0}};
    end
  end

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < PIL_HYP; k = k + 1) begin
        chk_reg[k]  <= {CRX_PRBS_W{1'b0}};
        chk_fill[k] <= 3'd0;
        chk_run[k]  <= {PIL_RUN_W{1'b0}};
      end
    end else if (sync_clear || (sync_run && locked_next)) begin
      for (k = 0; k < PIL_HYP; k = k + 1) begin
        chk_reg[k]  <= {CRX_PRBS_W{1'b0}};
        chk_fill[k] <= 3'd0;
        chk_run[k]  <= {PIL_RUN_W{1'b0}};
      end
    end else if (sync_run) begin
      for (k = 0; k < PIL_HYP; k = k + 1) begin
        chk_reg[k]  <= chk_reg_next[k];
        chk_fill[k] <= chk_fill[k] == FILL_FULL ? chk_fill[k] : chk_fill[k] + 1'b1;
        chk_run[k]  <= chk_run_next[k];
      end
    end
  end

endmodule
