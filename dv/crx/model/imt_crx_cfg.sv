// Committed receiver settings

typedef struct {
  int los_thresh;
  int sat_limit;
  int freq_init;
  int freq_gain;
  int slope_gain;
  int fd_thresh;
  int bps_limit;
  int lane_margin;
  int slip_confirm;
  int loss_limit;
  int cma_words;
  int sync_timeout;
  int acq_timeout;
  bit hold_cma;
  bit freeze;
  bit restart;
  int mu_cma;
  int mu_dd;
  int u_log2;
  int cma_radius;
  bit tap_load;
  int tap_i[CRX_FILTERS*CRX_TAPS];
  int tap_q[CRX_FILTERS*CRX_TAPS];
  int llr_gain;
  int prior;
} crx_cfg_t;
