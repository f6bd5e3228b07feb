// Word records passed between the unit models

// Input unit output
typedef struct {
  int tag;
  bit [CRX_WFLAG_W-1:0] flags;
  int sat_count;
  int power;
  int xi[CRX_EXT];
  int xq[CRX_EXT];
  int yi[CRX_EXT];
  int yq[CRX_EXT];
} crx_ext_word_t;

// Symbol word after the equalizer, frequency or phase stages
typedef struct {
  int tag;
  bit [CRX_WFLAG_W-1:0] flags;
  int xi[CRX_SYMS];
  int xq[CRX_SYMS];
  int yi[CRX_SYMS];
  int yq[CRX_SYMS];
} crx_sym_word_t;
