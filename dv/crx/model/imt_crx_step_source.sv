// Pilot step source

class imt_crx_step_source;
  localparam int LANE = 5;
  localparam int WORDS = 520;
  localparam int STEP_PILOT = 400;

  imt_crx_prbs prbs[2];
  int weak_pilots[$];
  int turned_pilot;
  int random_state;
  int sent_i[2][WORDS][CRX_SYMS];
  int sent_q[2][WORDS][CRX_SYMS];

  // A quarter turn on X from aligned pilot 400 on, weak pilots of X at the inner level with the signs they
  // are received with, and one more pilot of X turned a quarter
  function new(int weak_list[$], int turned);
    prbs[0] = new(0, 7'h5b);
    prbs[1] = new(1, 7'h2e);
    weak_pilots = weak_list;
    turned_pilot = turned;
    random_state = 12345;
  endfunction

  // Build word k, pilots at the corners and 16QAM data; words must be asked for in order
  function void next_word(int k, output crx_sym_word_t word);
    int value_i;
    int value_q;
    int turns;
    int held;
    bit [1:0] bits;
    bit [3:0] data;
    for (int j = 0; j < CRX_SYMS; j++)
      for (int p = 0; p < 2; p++) begin
        if (j == LANE) begin
          bits = prbs[p].next_pilot();
          value_i = bits[0] ? -3 * CRX_LVL : 3 * CRX_LVL;
          value_q = bits[1] ? -3 * CRX_LVL : 3 * CRX_LVL;
          if (p == 0 && k inside {weak_pilots}) begin
            value_i = value_i / 3;
            value_q = value_q / 3;
          end
        end else begin
          random_state = random_state * 1103515245 + 12345;
          data = 4'(random_state >>> 16);
          crx_map_16qam(data, value_i, value_q);
          value_i = value_i * CRX_LVL;
          value_q = value_q * CRX_LVL;
        end
        sent_i[p][k][j] = value_i;
        sent_q[p][k][j] = value_q;

        // Turn X by i for the step and once more at the turned pilot
        turns = p == 0 && (k > STEP_PILOT || (k == STEP_PILOT && j >= LANE)) ? 1 : 0;
        if (p == 0 && k == turned_pilot && j == LANE) turns++;
        for (int n = 0; n < turns; n++) begin
          held = value_i;
          value_i = -value_q;
          value_q = held;
        end
        if (p == 0) begin
          word.xi[j] = value_i;
          word.xq[j] = value_q;
        end else begin
          word.yi[j] = value_i;
          word.yq[j] = value_q;
        end
      end
    word.tag = k;
    word.flags = 0;
  endfunction
endclass
