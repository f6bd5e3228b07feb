// Pilot unit against the reference model

module tb_crx_pilot_model;
  import imt_crx_model_pkg::*;

  localparam int NO_PILOT = -1;
  localparam int WORD_W = 20 * CRX_SYMS;

  logic clk = 1'b0;
  logic rst_n;
  logic [7:0] cfg_lane_margin;
  logic [1:0] cfg_slip_confirm;
  logic [1:0] acq_state;
  logic acq_restart;
  logic bps_valid;
  logic [15:0] bps_tag;
  logic [WORD_W-1:0] bps_x;
  logic [WORD_W-1:0] bps_y;
  logic bps_outlier_x;
  logic bps_outlier_y;
  logic [1:0] bps_flags;
  logic pil_valid;
  logic [15:0] pil_tag;
  logic [4:0] pil_lane;
  logic [WORD_W-1:0] pil_x;
  logic [WORD_W-1:0] pil_y;
  logic [20:0] pil_erase;
  logic pil_fb_valid;
  logic [15:0] pil_fb_tag;
  logic [1:0] pil_fb_quad_x;
  logic [1:0] pil_fb_quad_y;
  logic pil_fb_dd_x;
  logic pil_fb_dd_y;
  logic [4:0] pil_fb_lane_x;
  logic [4:0] pil_fb_lane_y;
  logic [1:0] pil_fb_pilot_x;
  logic [1:0] pil_fb_pilot_y;
  logic pil_ev_valid;
  logic [15:0] pil_ev_tag;
  logic [1:0] pil_ev_flags;
  logic pil_ev_lane_ok;
  logic pil_ev_lane_fail;
  logic pil_ev_sync_ok;
  logic pil_ev_singular;
  logic pil_ev_disagree;
  logic pil_ev_slip;
  logic [4:0] pil_lane_x;
  logic [4:0] pil_lane_y;
  logic [1:0] pil_rot_x;
  logic [1:0] pil_rot_y;
  logic pil_poly_x;
  logic pil_poly_y;
  logic pil_swap;
  logic [1:0] pil_skew;

  always #5 clk = ~clk;

  imt_crx_pilot u_pilot (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_lane_margin (cfg_lane_margin),
      .cfg_slip_confirm(cfg_slip_confirm),
      .acq_state       (acq_state),
      .acq_restart     (acq_restart),
      .bps_valid       (bps_valid),
      .bps_tag         (bps_tag),
      .bps_x           (bps_x),
      .bps_y           (bps_y),
      .bps_outlier_x   (bps_outlier_x),
      .bps_outlier_y   (bps_outlier_y),
      .bps_flags       (bps_flags),
      .pil_valid       (pil_valid),
      .pil_tag         (pil_tag),
      .pil_lane        (pil_lane),
      .pil_x           (pil_x),
      .pil_y           (pil_y),
      .pil_erase       (pil_erase),
      .pil_fb_valid    (pil_fb_valid),
      .pil_fb_tag      (pil_fb_tag),
      .pil_fb_quad_x   (pil_fb_quad_x),
      .pil_fb_quad_y   (pil_fb_quad_y),
      .pil_fb_dd_x     (pil_fb_dd_x),
      .pil_fb_dd_y     (pil_fb_dd_y),
      .pil_fb_lane_x   (pil_fb_lane_x),
      .pil_fb_lane_y   (pil_fb_lane_y),
      .pil_fb_pilot_x  (pil_fb_pilot_x),
      .pil_fb_pilot_y  (pil_fb_pilot_y),
      .pil_ev_valid    (pil_ev_valid),
      .pil_ev_tag      (pil_ev_tag),
      .pil_ev_flags    (pil_ev_flags),
      .pil_ev_lane_ok  (pil_ev_lane_ok),
      .pil_ev_lane_fail(pil_ev_lane_fail),
      .pil_ev_sync_ok  (pil_ev_sync_ok),
      .pil_ev_singular (pil_ev_singular),
      .pil_ev_disagree (pil_ev_disagree),
      .pil_ev_slip     (pil_ev_slip),
      .pil_lane_x      (pil_lane_x),
      .pil_lane_y      (pil_lane_y),
      .pil_rot_x       (pil_rot_x),
      .pil_rot_y       (pil_rot_y),
      .pil_poly_x      (pil_poly_x),
      .pil_poly_y      (pil_poly_y),
      .pil_swap        (pil_swap),
      .pil_skew        (pil_skew)
  );

  int errors;
  int checks;
  int events_seen;

  function automatic logic [WORD_W-1:0] pack(const ref int value_i[CRX_SYMS], const ref int value_q[CRX_SYMS]);
    logic [WORD_W-1:0] bits;
    for (int j = 0; j < CRX_SYMS; j++) begin
      bits[20*j+:10] = 10'(value_i[j]);
      bits[20*j+10+:10] = 10'(value_q[j]);
    end
    return bits;
  endfunction

  function automatic void expect_bits(string name, int word, string what, logic [WORD_W-1:0] seen,
                                      logic [WORD_W-1:0] want);
    checks++;
    if (seen === want) return;
    errors++;
    if (errors <= 20) $error("%s: word %0d %s is %h, the model gives %h", name, word, what, seen, want);
  endfunction

  // Run one step case on the unit and on the model, word every cycle
  task automatic run_case(string name, int confirm, int weak_pilots[$], int turned_pilot);
    imt_crx_pilot_model model;
    imt_crx_step_source source;
    crx_cfg_t cfg;
    crx_sym_word_t word;
    crx_sym_word_t held_word;
    bit [CRX_SYMS-1:0] held_erase;
    int held_tag;
    int held_lane;
    bit held;
    int state;
    int next_state;
    int slips;
    int disagreements;

    model = new();
    source = new(weak_pilots, turned_pilot);
    cfg.lane_margin = 32;
    cfg.slip_confirm = confirm;
    state = CRX_ST_LANE;
    next_state = CRX_ST_LANE;
    held = 0;
    slips = 0;
    disagreements = 0;

    // Reset the unit between cases
    rst_n = 1'b0;
    bps_valid = 1'b0;
    acq_state = 2'(CRX_ST_LANE);
    acq_restart = 1'b0;
    cfg_lane_margin = 8'(cfg.lane_margin);
    cfg_slip_confirm = 2'(confirm);
    bps_outlier_x = 1'b0;
    bps_outlier_y = 1'b0;
    bps_flags = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int k = 0; k <= source.WORDS; k++) begin
      // Present the state that the events of the last release chose, clear of the clock edge
      #1;
      acq_state = 2'(next_state);
      state = next_state;
      #1;

      // Compare the released word of the previous release
      if (held) begin
        checks++;
        if (pil_valid !== 1'b1) begin
          errors++;
          $error("%s: word %0d not released", name, held_tag);
        end
        expect_bits(name, held_tag, "pil_tag", WORD_W'(pil_tag), WORD_W'(held_tag));
        expect_bits(name, held_tag, "pil_lane", WORD_W'(pil_lane), WORD_W'(held_lane));
        expect_bits(name, held_tag, "pil_erase", WORD_W'(pil_erase), WORD_W'(held_erase));
        expect_bits(name, held_tag, "pil_x", pil_x, pack(held_word.xi, held_word.xq));
        expect_bits(name, held_tag, "pil_y", pil_y, pack(held_word.yi, held_word.yq));
      end
      held = 0;

      // Compare the events and feedback of the release of word k - 5
      if (k > 0 && model.push(word, 0, 0, state, cfg)) begin
        expect_bits(name, model.rel_tag, "pil_ev_valid and pil_fb_valid", WORD_W'({pil_ev_valid, pil_fb_valid}),
                    WORD_W'(2'b11));
        expect_bits(name, model.rel_tag, "pil_ev_tag", WORD_W'(pil_ev_tag), WORD_W'(model.rel_tag));
        expect_bits(name, model.rel_tag, "pil_ev_flags", WORD_W'(pil_ev_flags), WORD_W'(model.ev_flags));
        expect_bits(name, model.rel_tag, "events",
                    WORD_W'({pil_ev_lane_ok, pil_ev_lane_fail, pil_ev_sync_ok, pil_ev_singular, pil_ev_disagree,
                             pil_ev_slip}),
                    WORD_W'({model.ev_lane_ok, model.ev_lane_fail, model.ev_sync_ok, model.ev_singular,
                             model.ev_disagree, model.ev_slip}));
        expect_bits(name, model.rel_tag, "feedback of X",
                    WORD_W'({pil_fb_quad_x, pil_fb_dd_x, pil_fb_lane_x, pil_fb_pilot_x}),
                    WORD_W'({2'(model.fb_quad[0]), model.fb_dd[0], 5'(model.fb_lane[0]), model.fb_pilot[0]}));
        expect_bits(name, model.rel_tag, "feedback of Y",
                    WORD_W'({pil_fb_quad_y, pil_fb_dd_y, pil_fb_lane_y, pil_fb_pilot_y}),
                    WORD_W'({2'(model.fb_quad[1]), model.fb_dd[1], 5'(model.fb_lane[1]), model.fb_pilot[1]}));
        slips += model.ev_slip;
        disagreements += model.ev_disagree;
        held_word = model.rel_word;
        held_erase = model.rel_erase;
        held_tag = model.rel_tag;
        held_lane = model.rel_lane;
        held = 1;
        if (model.ev_lane_ok) next_state = CRX_ST_SYNC;
        if (model.ev_sync_ok) next_state = CRX_ST_LOCKED;
      end

      // Drive word k
      if (k < source.WORDS) begin
        source.next_word(k, word);
        bps_valid = 1'b1;
        bps_tag = 16'(k);
        bps_x = pack(word.xi, word.xq);
        bps_y = pack(word.yi, word.yq);
      end else bps_valid = 1'b0;
      @(posedge clk);
    end
    if (next_state != CRX_ST_LOCKED) begin
      errors++;
      $error("%s: no lock", name);
    end
    events_seen += slips + disagreements;
    $display("pilot model: case %s: %0d slips, %0d disagreements, %0d checks so far, %0d errors", name, slips,
             disagreements, checks, errors);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    events_seen = 0;
    run_case("C3", 3, {}, NO_PILOT);
    run_case("C2 turned 430", 2, {}, 430);
    run_case("C2 weak 420", 2, {420}, NO_PILOT);
    run_case("C3 weak 402", 3, {402}, NO_PILOT);
    run_case("C3 weak 401", 3, {401}, NO_PILOT);
    run_case("C2 weak 401 turned 430", 2, {401}, 430);
    run_case("C3 weak 402 403", 3, {402, 403}, NO_PILOT);
    run_case("C3 weak 402 turned 403", 3, {402}, 403);
    run_case("C2 weak 401 turned 402", 2, {401}, 402);
    run_case("C1 weak 401", 1, {401}, NO_PILOT);
    run_case("C1 weak 401 402", 1, {401, 402}, NO_PILOT);
    run_case("C1 weak 400", 1, {400}, NO_PILOT);
    run_case("C1 weak 399", 1, {399}, NO_PILOT);
    run_case("C3 weak 399", 3, {399}, NO_PILOT);
    if (events_seen < 30) begin
      errors++;
      $error("only %0d slip and disagreement events compared", events_seen);
    end
    $display("pilot model: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
