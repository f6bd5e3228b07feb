// Pilot quadrant tracker of one output

module imt_crx_pilot_track (
    input wire clk,
    input wire rst_n,

    input wire       track_run,
    input wire       track_load,
    input wire       track_restart,
    input wire [1:0] confirm,
    input wire       load_poly,
    input wire [1:0] load_rot,
    input wire [6:0] load_gen,
    input wire [1:0] load_pred,

    input wire [1:0] corner_1,
    input wire       ok_1,
    input wire [1:0] corner_2,
    input wire       ok_2,
    input wire [1:0] corner_3,
    input wire       ok_3,
    input wire [1:0] corner_4,
    input wire       ok_4,

    output wire [1:0] dec_next,
    output reg  [1:0] dec_cur,
    output reg  [1:0] dec_old,
    output reg  [1:0] quad_old,
    output reg  [1:0] quad_cur,
    output wire [1:0] quad_next,
    output reg  [1:0] pred_cur,
    output wire [1:0] pred_next,
    output wire       after_bad,
    output reg        poly
);

  `include "imt_crx_params.vh"
  `include "imt_crx_pilot.vh"

  reg [CRX_PRBS_W-1:0] gen;

  // Predict the next four pilots
  wire [           1:0] pred_1 = poly ? {gen[2] ^ gen[6], gen[1] ^ gen[5]} :
      {gen[5] ^ gen[6], gen[4] ^ gen[5]};
  wire [CRX_PRBS_W-1:0] gen_1 = {gen[4:0], pred_1};
  wire [           1:0] pred_2 = poly ? {gen_1[2] ^ gen_1[6], gen_1[1] ^ gen_1[5]} :
      {gen_1[5] ^ gen_1[6], gen_1[4] ^ gen_1[5]};
  wire [           1:0] pred_3 = poly ? {gen_1[0] ^ gen_1[4], pred_2[1] ^ gen_1[3]} :
      {gen_1[3] ^ gen_1[4], gen_1[2] ^ gen_1[3]};
  wire [           1:0] pred_4 = poly ? {pred_2[0] ^ gen_1[2], pred_3[1] ^ gen_1[1]} :
      {gen_1[1] ^ gen_1[2], gen_1[0] ^ gen_1[1]};

  // Convert the predicted bits to corners
  wire [1:0] pcorner_1 = {pred_1[0], pred_1[1] ^ pred_1[0]};
  wire [1:0] pcorner_2 = {pred_2[0], pred_2[1] ^ pred_2[0]};
  wire [1:0] pcorner_3 = {pred_3[0], pred_3[1] ^ pred_3[0]};
  wire [1:0] pcorner_4 = {pred_4[0], pred_4[1] ^ pred_4[0]};

  // Quadrant errors against the current quadrant
  wire [1:0] q_1 = corner_1 - pcorner_1 - quad_cur;
  wire [1:0] q_2 = corner_2 - pcorner_2 - quad_cur;
  wire [1:0] q_3 = corner_3 - pcorner_3 - quad_cur;
  wire [1:0] q_4 = corner_4 - pcorner_4 - quad_cur;

  wire [1:0] confirm_eff = confirm == 2'd0 ? 2'd1 : confirm;

  // Let a weak pilot confirm when the next pilot is valid with the same rotation
  wire same_2 = q_2 == q_1 && (ok_2 || (ok_3 && q_3 == q_1));
  wire same_3 = q_3 == q_1 && (ok_3 || (ok_4 && q_4 == q_1));

  // Take a weak pilot with the predicted signs when valid pilots on both sides agree
  wire agreed_cur = dec_cur != PIL_DEC_DIS[1:0];
  wire weak_ok_1 = agreed_cur && ok_2 && q_2 == 2'd0;
  wire agree = q_1 == 2'd0 && (ok_1 || weak_ok_1);
  wire slip = ok_1 && !agree && (confirm_eff == 2'd1 || (same_2 && (confirm_eff == 2'd2 || same_3)));

  assign dec_next  = agree ? PIL_DEC_GOOD[1:0] : (slip ? PIL_DEC_SLIP[1:0] : PIL_DEC_DIS[1:0]);
  assign quad_next = slip ? quad_cur + q_1 : quad_cur;
  assign pred_next = pred_1;

  // Judge the pilot after the decision pilot against the new quadrant
  wire [1:0] q_2_after = corner_2 - pcorner_2 - quad_next;
  wire [1:0] q_3_after = corner_3 - pcorner_3 - quad_next;
  wire weak_ok_2 = (agree || slip) && ok_3 && q_3_after == 2'd0;
  assign after_bad = q_2_after != 2'd0 || !(ok_2 || weak_ok_2);

  // Update at every locked release
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen      <= {CRX_PRBS_W{1'b0}};
      dec_cur  <= PIL_DEC_GOOD[1:0];
      dec_old  <= PIL_DEC_GOOD[1:0];
      quad_old <= 2'd0;
      quad_cur <= 2'd0;
      pred_cur <= 2'd0;
      poly     <= 1'b0;
    end else if (track_restart) begin
      gen      <= {CRX_PRBS_W{1'b0}};
      dec_cur  <= PIL_DEC_GOOD[1:0];
      dec_old  <= PIL_DEC_GOOD[1:0];
      quad_old <= 2'd0;
      quad_cur <= 2'd0;
      pred_cur <= 2'd0;
      poly     <= 1'b0;
    end else if (track_load) begin
      gen      <= load_gen;
      dec_cur  <= PIL_DEC_GOOD[1:0];
      dec_old  <= PIL_DEC_GOOD[1:0];
      quad_old <= load_rot;
      quad_cur <= load_rot;
      pred_cur <= load_pred;
      poly     <= load_poly;
    end else if (track_run) begin
      gen      <= gen_1;
      dec_cur  <= dec_next;
      dec_old  <= dec_cur;
      quad_old <= quad_cur;
      quad_cur <= quad_next;
      pred_cur <= pred_next;
    end
  end

endmodule
