// Equalizer model

class imt_crx_fir_model;
  // Applied taps, index 9f+k
  int tap_i[CRX_FILTERS*CRX_TAPS];
  int tap_q[CRX_FILTERS*CRX_TAPS];

  function new();
    init_taps();
  endfunction

  function void init_taps();
    for (int t = 0; t < CRX_FILTERS * CRX_TAPS; t++) begin
      tap_i[t] = 0;
      tap_q[t] = 0;
    end
    tap_i[CRX_F_XX*CRX_TAPS+CRX_TAP_CENTER] = CRX_TAP_ONE;
    tap_i[CRX_F_YY*CRX_TAPS+CRX_TAP_CENTER] = CRX_TAP_ONE;
  endfunction

  // Round half away from zero and saturate one sum
  static function int scale(int sum);
    int value;
    if (sum >= 0) value = (sum + (1 << (CRX_FIR_SHIFT - 1))) >>> CRX_FIR_SHIFT;
    else value = -(((1 << (CRX_FIR_SHIFT - 1)) - sum) >>> CRX_FIR_SHIFT);
    return crx_sat(value, CRX_SYM_MAX);
  endfunction

  // Filter one extended word into 21 symbols per polarization
  function void process(const ref crx_ext_word_t ext, ref crx_sym_word_t out);
    int acc_xi, acc_xq, acc_yi, acc_yq;
    int s;
    int base_xx, base_xy, base_yx, base_yy;
    base_xx = CRX_F_XX * CRX_TAPS;
    base_xy = CRX_F_XY * CRX_TAPS;
    base_yx = CRX_F_YX * CRX_TAPS;
    base_yy = CRX_F_YY * CRX_TAPS;
    for (int j = 0; j < CRX_SYMS; j++) begin
      acc_xi = 0;
      acc_xq = 0;
      acc_yi = 0;
      acc_yq = 0;
      for (int k = 0; k < CRX_TAPS; k++) begin
        s = 2 * j + 8 - k;
        acc_xi += tap_i[base_xx+k] * ext.xi[s] - tap_q[base_xx+k] * ext.xq[s]
                + tap_i[base_xy+k] * ext.yi[s] - tap_q[base_xy+k] * ext.yq[s];
        acc_xq += tap_i[base_xx+k] * ext.xq[s] + tap_q[base_xx+k] * ext.xi[s]
                + tap_i[base_xy+k] * ext.yq[s] + tap_q[base_xy+k] * ext.yi[s];
        acc_yi += tap_i[base_yx+k] * ext.xi[s] - tap_q[base_yx+k] * ext.xq[s]
                + tap_i[base_yy+k] * ext.yi[s] - tap_q[base_yy+k] * ext.yq[s];
        acc_yq += tap_i[base_yx+k] * ext.xq[s] + tap_q[base_yx+k] * ext.xi[s]
                + tap_i[base_yy+k] * ext.yq[s] + tap_q[base_yy+k] * ext.yi[s];
      end
      out.xi[j] = scale(acc_xi);
      out.xq[j] = scale(acc_xq);
      out.yi[j] = scale(acc_yi);
      out.yq[j] = scale(acc_yq);
    end
    out.tag = ext.tag;
    out.flags = ext.flags;
  endfunction
endclass
