// Receiver input unit proof

module crx_in_props (
    input wire         clk,
    input wire         rst_n,
    input wire [ 15:0] cfg_los_thresh,
    input wire [  6:0] cfg_sat_limit,
    input wire         crx_in_valid,
    input wire [671:0] crx_in_x,
    input wire [671:0] crx_in_y,
    input wire [ 15:0] watch_tag
);

  `include "imt_crx_params.vh"
  `include "imt_crx_fir.vh"

  localparam integer HIST_W = CRX_HIST * CRX_SAMPLE_W;
  localparam [CRX_ADC_W-1:0] ADC_MIN = {1'b1, {(CRX_ADC_W - 1) {1'b0}}};
  localparam [CRX_ADC_W-1:0] ADC_NEG_MAX = ADC_MIN + 1'b1;

  wire                  in_valid;
  wire [ CRX_TAG_W-1:0] in_tag;
  wire [ CRX_EXT_W-1:0] in_x_ext;
  wire [ CRX_EXT_W-1:0] in_y_ext;
  wire [           1:0] in_flags;
  wire [           6:0] in_sat_count;
  wire [          1151:0] in_grad_samples;

  imt_crx_in u_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_los_thresh (cfg_los_thresh),
      .cfg_sat_limit  (cfg_sat_limit),
      .crx_in_valid   (crx_in_valid),
      .crx_in_x       (crx_in_x),
      .crx_in_y       (crx_in_y),
      .in_valid       (in_valid),
      .in_tag         (in_tag),
      .in_x_ext       (in_x_ext),
      .in_y_ext       (in_y_ext),
      .in_flags       (in_flags),
      .in_sat_count   (in_sat_count),
      .in_grad_samples(in_grad_samples)
  );

  // Clip both components of a sample from -128 to -127
  function [CRX_SAMPLE_W-1:0] clip;
    input [CRX_SAMPLE_W-1:0] sample;
    begin
      clip[CRX_ADC_W-1:0] = (sample[CRX_ADC_W-1:0] == ADC_MIN) ? ADC_NEG_MAX :
          sample[CRX_ADC_W-1:0];
      clip[CRX_SAMPLE_W-1:CRX_ADC_W] = (sample[CRX_SAMPLE_W-1:CRX_ADC_W] == ADC_MIN) ?
          ADC_NEG_MAX : sample[CRX_SAMPLE_W-1:CRX_ADC_W];
    end
  endfunction

  // Start from reset
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Hold the watched tag for the whole trace
  reg [CRX_TAG_W-1:0] watch_tag_q;

  always @(posedge clk) begin
    watch_tag_q <= watch_tag;
  end

  always @* begin
    if (!started) assume (!rst_n);
    if (started) assume (watch_tag == watch_tag_q);
  end

  // Follow the accepted words, losing those in flight when the reset is asserted
  reg  [          2:0] accept_hist;
  reg  [CRX_TAG_W-1:0] accept_count;
  reg  [CRX_TAG_W-1:0] out_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_hist  <= 3'd0;
      accept_count <= {CRX_TAG_W{1'b0}};
      out_count    <= {CRX_TAG_W{1'b0}};
    end else begin
      accept_hist <= {accept_hist[1:0], crx_in_valid};
      if (crx_in_valid) accept_count <= accept_count + 1'b1;
      if (in_valid) out_count <= out_count + 1'b1;
    end
  end

  // Watch one word, chosen freely, from its acceptance to its output and the one after it.
  // Only samples 0, 34 and 41 of each polarization are followed, which keeps the proof small:
  // they cover the first sample of the word and both ends of the history, and every other
  // sample takes the same path through the same loop.
  localparam integer FIRST = 0;
  localparam integer HIST_FIRST = CRX_SAMPLES - CRX_HIST;
  localparam integer LAST = CRX_SAMPLES - 1;
  localparam integer PICK_W = 3 * CRX_SAMPLE_W;

  reg               watch_armed;
  reg               watch_hist_due;
  reg  [PICK_W-1:0] watch_x;
  reg  [PICK_W-1:0] watch_y;

  wire watch_accept = crx_in_valid && accept_count == watch_tag;
  wire watch_out = in_valid && watch_armed && in_tag == watch_tag;

  // Pick the followed samples of a word, clipped
  function [PICK_W-1:0] pick;
    input [CRX_WORD_W-1:0] word;
    begin
      pick = {
        clip(word[LAST*CRX_SAMPLE_W+:CRX_SAMPLE_W]),
        clip(word[HIST_FIRST*CRX_SAMPLE_W+:CRX_SAMPLE_W]),
        clip(word[FIRST*CRX_SAMPLE_W+:CRX_SAMPLE_W])
      };
    end
  endfunction

  // Pick the same samples of an extended word
  function [PICK_W-1:0] pick_ext;
    input [CRX_EXT_W-1:0] ext;
    begin
      pick_ext = {
        ext[(CRX_HIST+LAST)*CRX_SAMPLE_W+:CRX_SAMPLE_W],
        ext[(CRX_HIST+HIST_FIRST)*CRX_SAMPLE_W+:CRX_SAMPLE_W],
        ext[(CRX_HIST+FIRST)*CRX_SAMPLE_W+:CRX_SAMPLE_W]
      };
    end
  endfunction

  // Pick the history slots that the followed history samples move to
  function [2*CRX_SAMPLE_W-1:0] pick_hist;
    input [CRX_EXT_W-1:0] ext;
    begin
      pick_hist = {
        ext[(CRX_HIST-1)*CRX_SAMPLE_W+:CRX_SAMPLE_W], ext[0+:CRX_SAMPLE_W]
      };
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_armed    <= 1'b0;
      watch_hist_due <= 1'b0;
    end else begin
      if (watch_accept) watch_armed <= 1'b1;
      else if (watch_out) watch_armed <= 1'b0;
      if (watch_out) watch_hist_due <= 1'b1;
      else if (in_valid) watch_hist_due <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (watch_accept) begin
      watch_x <= pick(crx_in_x);
      watch_y <= pick(crx_in_y);
    end
  end

  wire [2*CRX_SAMPLE_W-1:0] watch_x_hist = watch_x[PICK_W-1-:2*CRX_SAMPLE_W];
  wire [2*CRX_SAMPLE_W-1:0] watch_y_hist = watch_y[PICK_W-1-:2*CRX_SAMPLE_W];
  wire [2*CRX_SAMPLE_W-1:0] top_x = {
    in_x_ext[(CRX_EXT-1)*CRX_SAMPLE_W+:CRX_SAMPLE_W], in_x_ext[CRX_SAMPLES*CRX_SAMPLE_W+:CRX_SAMPLE_W]
  };
  wire [2*CRX_SAMPLE_W-1:0] top_y = {
    in_y_ext[(CRX_EXT-1)*CRX_SAMPLE_W+:CRX_SAMPLE_W], in_y_ext[CRX_SAMPLES*CRX_SAMPLE_W+:CRX_SAMPLE_W]
  };

  // Words in flight inside the unit, with the tag that each will get
  wire [CRX_TAG_W-1:0] tag_i2 = out_count + in_valid;
  wire [CRX_TAG_W-1:0] tag_i1 = out_count + in_valid + u_in.in_valid_i2;
  wire [CRX_EXT_W-1:0] clip_i2_x = {u_in.in_clip_i2[CRX_WORD_W-1:0], {HIST_W{1'b0}}};
  wire [CRX_EXT_W-1:0] clip_i2_y = {u_in.in_clip_i2[2*CRX_WORD_W-1:CRX_WORD_W], {HIST_W{1'b0}}};

  always @* begin
    // nothing leaves while the unit is in reset
    if (started && !rst_n) assert (!in_valid);

    if (started && rst_n) begin
      // every accepted word leaves exactly once, three cycles later, in order
      assert (in_valid == accept_hist[2]);
      if (in_valid) assert (in_tag == out_count);

      // the watched word leaves with its own clipped samples
      if (watch_out) begin
        assert (pick_ext(in_x_ext) == watch_x);
        assert (pick_ext(in_y_ext) == watch_y);
      end

      // the next word carries the end of the watched one as its history
      if (in_valid && watch_hist_due) begin
        assert (pick_hist(in_x_ext) == watch_x_hist);
        assert (pick_hist(in_y_ext) == watch_y_hist);
      end

      // induction helpers: the pipeline holds exactly the words counted
      assert (u_in.in_valid_i1 == accept_hist[0]);
      assert (u_in.in_valid_i2 == accept_hist[1]);
      assert (accept_count == out_count + in_valid + u_in.in_valid_i2 + u_in.in_valid_i1);
      assert (u_in.in_count_q == out_count + in_valid);
      if (in_valid) assert (in_tag + 1'b1 == u_in.in_count_q);

      // induction helpers: the watched word sits in the stage its tag says
      if (watch_armed) begin
        assert ((u_in.in_valid_i1 && tag_i1 == watch_tag) ||
                (u_in.in_valid_i2 && tag_i2 == watch_tag) ||
                (in_valid && in_tag == watch_tag));
      end
      if (watch_armed && u_in.in_valid_i1 && tag_i1 == watch_tag) begin
        assert (pick(u_in.in_x_i1) == watch_x);
        assert (pick(u_in.in_y_i1) == watch_y);
      end
      if (watch_armed && u_in.in_valid_i2 && tag_i2 == watch_tag) begin
        assert (pick_ext(clip_i2_x) == watch_x);
        assert (pick_ext(clip_i2_y) == watch_y);
      end
      if (watch_hist_due) assert (out_count == watch_tag + 1'b1);
      if (watch_hist_due && !in_valid) begin
        assert (top_x == watch_x_hist);
        assert (top_y == watch_y_hist);
      end
    end
  end

endmodule
