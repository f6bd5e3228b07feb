// Input unit model

class imt_crx_in_model;
  int history_xi[CRX_HIST];
  int history_xq[CRX_HIST];
  int history_yi[CRX_HIST];
  int history_yq[CRX_HIST];
  int word_index;

  function new();
    reset();
  endfunction

  function void reset();
    for (int k = 0; k < CRX_HIST; k++) begin
      history_xi[k] = 0;
      history_xq[k] = 0;
      history_yi[k] = 0;
      history_yq[k] = 0;
    end
    word_index = 0;
  endfunction

  // Clip the most negative code
  static function int clip(bit [7:0] code);
    int value;
    value = $signed(code);
    return value == -128 ? -127 : value;
  endfunction

  // Clip one sample, add its power and count it when a component is at full scale
  static function void take_sample(bit [15:0] code, ref int value_i, ref int value_q, ref int saturated,
                                   ref int power_sum);
    value_i = clip(code[7:0]);
    value_q = clip(code[15:8]);
    if (value_i == CRX_ADC_MAX || value_i == -CRX_ADC_MAX || value_q == CRX_ADC_MAX || value_q == -CRX_ADC_MAX)
      saturated++;
    power_sum += value_i * value_i + value_q * value_q;
  endfunction

  // Accept one input word and form its extended word
  function void process(bit [CRX_WORD_W-1:0] in_x, bit [CRX_WORD_W-1:0] in_y, const ref crx_cfg_t cfg,
                        ref crx_ext_word_t ext);
    int saturated;
    int power_sum;
    saturated = 0;
    power_sum = 0;
    for (int k = 0; k < CRX_HIST; k++) begin
      ext.xi[k] = history_xi[k];
      ext.xq[k] = history_xq[k];
      ext.yi[k] = history_yi[k];
      ext.yq[k] = history_yq[k];
    end
    for (int k = 0; k < CRX_SAMPLES; k++) begin
      take_sample(in_x[16*k+:16], ext.xi[CRX_HIST+k], ext.xq[CRX_HIST+k], saturated, power_sum);
      take_sample(in_y[16*k+:16], ext.yi[CRX_HIST+k], ext.yq[CRX_HIST+k], saturated, power_sum);
    end
    for (int k = 0; k < CRX_HIST; k++) begin
      history_xi[k] = ext.xi[CRX_SAMPLES+k];
      history_xq[k] = ext.xq[CRX_SAMPLES+k];
      history_yi[k] = ext.yi[CRX_SAMPLES+k];
      history_yq[k] = ext.yq[CRX_SAMPLES+k];
    end
    ext.tag = word_index & 16'hffff;
    ext.sat_count = saturated;
    ext.power = power_sum >> 6;
    ext.flags = '0;
    ext.flags[CRX_WFLAG_SAT] = saturated > cfg.sat_limit;
    ext.flags[CRX_WFLAG_LOS] = ext.power < cfg.los_thresh;
    word_index++;
  endfunction
endclass
