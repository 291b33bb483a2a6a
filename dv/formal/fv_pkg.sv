// Reduced configuration of the proofs

package fv_pkg;
  import kh_pkg::*;

  // Keep two of everything that is arbitrated or tracked, so that requests can meet
  localparam kh_cfg_t FvCfgBase = '{
      num_queues: 2,
      num_tags: 4,
      admin_tags: 1,
      fetch_slots: 2,
      fetch_max: 2,
      walkers: 2,
      rd_tags: 4,
      rd_tags_per_walker: 1,
      wr_bursts: 4,
      banks: 4,
      bank_rows: 8,
      slots: 4,
      rd_slot_cap: 3,
      wr_slot_cap: 3,
      fw_slot_cap: 1,
      walker_reserve: 1,
      rd_lookahead: 2,
      vectors: 2,
      namespaces: 1,
      mdts_default: 7,
      cpl_merge: 2,
      port_queue: 2,
      pi_en: 1'b0,
      sgl_en: 1'b0
  };

  // Set the tag pool and the walkers of one proof
  function automatic kh_cfg_t fv_cfg(int unsigned num_tags, int unsigned admin_tags,
                                     int unsigned walkers, int unsigned walker_reserve);
    kh_cfg_t cfg;
    cfg = FvCfgBase;
    cfg.num_tags = num_tags;
    cfg.admin_tags = admin_tags;
    cfg.walkers = walkers;
    cfg.walker_reserve = walker_reserve;
    return cfg;
  endfunction

endpackage
