// Word-rate bus types of one configuration, declared where a module knows its CFG.
`ifndef NRX_TYPEDEF_SVH
`define NRX_TYPEDEF_SVH

// Raw ADC word and corrected word x
`define NRX_TYPEDEF_SAMPLE_WORD(name, cfg) \
  typedef struct packed { \
    logic valid; \
    logic [cfg.par-1:0][nrx_pkg::NRX_X_W-1:0] sample; \
  } name;

// Equalized word y
`define NRX_TYPEDEF_EQ_WORD(name, cfg) \
  typedef struct packed { \
    logic valid; \
    logic [cfg.par-1:0][nrx_pkg::NRX_Y_W-1:0] sample; \
  } name;

// Decided symbols (level index 0..3 for -3, -1, +1, +3) with reliability flags
`define NRX_TYPEDEF_DEC_WORD(name, cfg) \
  typedef struct packed { \
    logic valid; \
    logic [cfg.par-1:0][nrx_pkg::NRX_SYM_W-1:0] symbol; \
    logic [cfg.par-1:0] flag; \
  } name;

// PCS word: two Gray bits a slot, slot m in bits 2m+1 (msb) and 2m
`define NRX_TYPEDEF_PCS_WORD(name, cfg) \
  typedef struct packed { \
    logic valid; \
    logic [2*cfg.par-1:0] data; \
    logic [cfg.par-1:0] flag; \
    logic slip; \
    logic slip_repeat; \
  } name;

`define NRX_TYPEDEF_ALL(cfg) \
  `NRX_TYPEDEF_SAMPLE_WORD(nrx_sample_word_t, cfg) \
  `NRX_TYPEDEF_EQ_WORD(nrx_eq_word_t, cfg) \
  `NRX_TYPEDEF_DEC_WORD(nrx_dec_word_t, cfg) \
  `NRX_TYPEDEF_PCS_WORD(nrx_pcs_word_t, cfg)

`endif
