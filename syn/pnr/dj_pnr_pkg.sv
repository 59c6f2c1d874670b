// reduced builds for layout of the units past 40,000 cells
package dj_pnr_pkg;
  import dj_pkg::*;

  localparam dj_cfg_t DJ_CFG_L20 = '{
      lanes: 20,
      parts: 4,
      msg_w: 5,
      max_mb: 6,
      max_nb: 72,
      codes: 8,
      sq_depth: 32,
      cq_depth: 32,
      llr_bufs: 3,
      hd_bufs: 4,
      dense_rows: 8
  };

  localparam dj_cfg_t DJ_CFG_L40 = '{
      lanes: 40,
      parts: 4,
      msg_w: 5,
      max_mb: 6,
      max_nb: 72,
      codes: 8,
      sq_depth: 32,
      cq_depth: 32,
      llr_bufs: 3,
      hd_bufs: 4,
      dense_rows: 8
  };

endpackage
