// Release timer proof

module imt_iter_rel_props (
    input wire clk,
    input wire rst_n,
    input wire cnd_eob,
    input wire probe
);

  `include "imt_params.vh"

  localparam integer REL_DELAY = IMT_L_REL - IMT_OUT_REL_LAT - IMT_FRM_DELAY - IMT_COND_DELAY;
  localparam [8:0] AGE_MAX = 9'd511;

  wire rel_start;
  wire rel_oslot;

  imt_iter_rel u_rel (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnd_eob  (cnd_eob),
      .rel_start(rel_start),
      .rel_oslot(rel_oslot)
  );

  // Start from reset
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (!rst_n);
  end

  // Keep block ends apart and quiet in reset
  reg [8:0] eob_gap;
  reg [8:0] rel_gap;
  reg [8:0] reset_age;
  reg       eob_parity;

  always @(posedge clk) begin
    if (!rst_n) begin
      eob_gap    <= AGE_MAX;
      rel_gap    <= AGE_MAX;
      reset_age  <= 9'd1;
      eob_parity <= 1'b0;
    end else begin
      eob_gap    <= cnd_eob ? 9'd1 : (eob_gap == AGE_MAX ? AGE_MAX : eob_gap + 9'd1);
      rel_gap    <= rel_start ? 9'd1 : (rel_gap == AGE_MAX ? AGE_MAX : rel_gap + 9'd1);
      reset_age  <= reset_age == AGE_MAX ? AGE_MAX : reset_age + 9'd1;
      eob_parity <= eob_parity ^ cnd_eob;
    end
  end

  always @* begin
    if (!rst_n) assume (!cnd_eob);
    if (cnd_eob) assume (eob_gap >= IMT_BLK_MIN_GAP);
  end

  // Follow one probed cycle to its release point
  reg       track;
  reg       track_eob;
  reg       track_slot;
  reg [8:0] track_age;

  always @(posedge clk) begin
    if (!rst_n || !started) begin
      track     <= 1'b0;
      track_eob <= 1'b0;
      track_age <= 9'd0;
      track_slot <= 1'b0;
    end else if (!track && probe) begin
      track      <= 1'b1;
      track_eob  <= cnd_eob;
      track_slot <= eob_parity;
      track_age  <= 9'd1;
    end else if (track && track_age != AGE_MAX) begin
      track_age <= track_age + 9'd1;
    end
  end

  // Check each property
  always @* begin
    if (rst_n && started) begin
      // each block end fires once, exactly at its delay, on its own slot
      if (track && track_age == REL_DELAY) begin
        assert (rel_start == track_eob);
        if (track_eob) assert (rel_oslot == track_slot);
      end

      // nothing fires before a block end can have reached it
      if (rel_start) assert (reset_age > REL_DELAY);

      // releases in order and never overlapping
      if (rel_start) assert (rel_gap >= IMT_BLK_MIN_GAP);

      // a new timer never lands on a running one
      if (cnd_eob) assert (!u_rel.rel_active[u_rel.rel_next]);
    end
  end

  // Induction helpers
  wire [1:0] slot_0 = u_rel.rel_next - 2'd1;
  wire [1:0] slot_1 = u_rel.rel_next - 2'd2;
  wire [1:0] slot_2 = u_rel.rel_next - 2'd3;
  wire [1:0] slot_3 = u_rel.rel_next;
  wire [9:0] wait_plus = REL_DELAY - 1;

  integer i;
  reg     track_found;
  reg     track_match;

  always @* begin
    track_found = 1'b0;
    track_match = 1'b0;
    for (i = 0; i < 4; i = i + 1) begin
      if (u_rel.rel_active[i] && {1'b0, u_rel.rel_count[i]} + {1'b0, track_age} == wait_plus) begin
        track_found = 1'b1;
        if (i[0] == track_slot) track_match = 1'b1;
      end
    end
  end

  always @* begin
    if (rst_n && started) begin
      // count left on the newest timer follows the last block end
      if (eob_gap <= wait_plus) begin
        assert (u_rel.rel_active[slot_0]);
        assert ({1'b0, u_rel.rel_count[slot_0]} + {1'b0, eob_gap} == wait_plus);
      end else begin
        assert (!u_rel.rel_active[slot_0]);
      end

      // older timers trail by a block spacing
      if (u_rel.rel_active[slot_1]) begin
        assert (u_rel.rel_active[slot_0]);
        assert (u_rel.rel_count[slot_0] >= u_rel.rel_count[slot_1] + IMT_BLK_MIN_GAP);
      end
      if (u_rel.rel_active[slot_2]) begin
        assert (u_rel.rel_active[slot_1]);
        assert (u_rel.rel_count[slot_1] >= u_rel.rel_count[slot_2] + IMT_BLK_MIN_GAP);
      end
      assert (!u_rel.rel_active[slot_3]);

      // a timer started after the reset
      for (i = 0; i < 4; i = i + 1) begin
        if (u_rel.rel_active[i]) begin
          assert ({1'b0, u_rel.rel_count[i]} + {1'b0, reset_age} > wait_plus);
          if (rel_gap < IMT_BLK_MIN_GAP) assert (u_rel.rel_count[i] + rel_gap >= IMT_BLK_MIN_GAP - 1);
        end
      end

      // the probed cycle has its own timer, or none
      assert (eob_parity == u_rel.rel_next[0]);
      if (track) assert (track_age != 9'd0);
      if (track && track_eob) assert (eob_gap <= track_age);
      if (track && track_age < REL_DELAY) begin
        assert (track_found == track_eob);
        if (track_eob) assert (track_match);
      end
    end
  end

endmodule
