// Read tracker proof sizes

  // Shrink the build's configuration
  function automatic ion_cfg_t reduced();
    ion_cfg_t cfg;
    cfg               = BuildCfg;
    cfg.num_tags      = 4;
    cfg.num_row_ids   = 2;
    cfg.buf_beats     = 16;
    cfg.release_depth = 4;
    return cfg;
  endfunction

  localparam ion_cfg_t Cfg = reduced();
  localparam int unsigned Tags = Cfg.num_tags;
  localparam int unsigned Ids = Cfg.num_row_ids;
  localparam int unsigned Beats = Cfg.buf_beats;
  localparam int unsigned ReadsPerId = Tags / Ids;

  typedef logic [$clog2(Tags)-1:0] tag_t;
  typedef logic [$clog2(Beats)-1:0] slot_t;
  typedef logic [RowBeatWidth-1:0] beat_t;
  typedef logic [7:0] units_t;
  typedef logic [3:0] address_t;
