// Release timers

module imt_iter_rel (
    input  wire clk,
    input  wire rst_n,
    input  wire cnd_eob,
    output reg  rel_start,
    output reg  rel_oslot
);

  `include "imt_params.vh"

  localparam integer TIMERS = 4;
  localparam integer COUNT_W = 9;
  // cnd_eob is at A + 11, and the load and fire registers add two cycles
  localparam integer REL_WAIT = IMT_L_REL - IMT_OUT_REL_LAT - IMT_FRM_DELAY - IMT_COND_DELAY - 2;
  localparam [COUNT_W-1:0] WAIT_COUNT = REL_WAIT[COUNT_W-1:0];

  integer               i;

  reg     [        1:0] rel_next;
  reg     [ TIMERS-1:0] rel_active;
  reg     [COUNT_W-1:0] rel_count  [0:TIMERS-1];
  reg                   fire;
  reg                   fire_slot;

  // Find the timer that expires
  always @* begin
    fire      = 1'b0;
    fire_slot = 1'b0;
    for (i = 0; i < TIMERS; i = i + 1) begin
      if (rel_active[i] && rel_count[i] == {COUNT_W{1'b0}}) begin
        fire      = 1'b1;
        fire_slot = i[0];
      end
    end
  end

  // Start a timer at each block end, in block order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_next   <= 2'd0;
      rel_active <= {TIMERS{1'b0}};
      rel_start  <= 1'b0;
      rel_oslot  <= 1'b0;
      for (i = 0; i < TIMERS; i = i + 1) begin
        rel_count[i] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < TIMERS; i = i + 1) begin
        if (rel_active[i]) begin
          rel_count[i] <= rel_count[i] - 1'b1;
          if (rel_count[i] == {COUNT_W{1'b0}}) begin
            rel_active[i] <= 1'b0;
          end
        end
      end
      if (cnd_eob) begin
        rel_active[rel_next] <= 1'b1;
        rel_count[rel_next]  <= WAIT_COUNT;
        rel_next             <= rel_next + 2'd1;
      end
      rel_start <= fire;
      if (fire) begin
        rel_oslot <= fire_slot;
      end
    end
  end

endmodule
