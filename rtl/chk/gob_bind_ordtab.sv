// Order table checker binding

bind gob_ordtab gob_ordtab_chk u_ordtab_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .init_done      (init_done),
  .walking        (walking_q),
  .issue_valid    (pipe.s[1].valid),
  .s5_valid       (pipe.s[5].valid),
  .s5_etype       (pipe.s[5].evt.etype),
  .exc            (ord.exc),
  .lvl_valid      (ord.lvl_valid),
  .main_ram_we    (main_ram_we),
  .main_bank      (main_bank),
  .main_stash_we  (main_stash_we),
  .main_stash_idx (main_stash_idx),
  .eng_we         (eng_we),
  .eng_stash_we   (eng_stash_we),
  .eng_stash_idx  (eng_stash_idx),
  .stash_reserved (stash_reserved),
  .stash_used     (stash_used),
  .ram_match      (ram_match),
  .stash_hit      (stash_hit),
  .hist_match     (hist_match),
  .sweep_we       (sweep_we),
  .sweep_bank     (sweep_bank),
  .sweep_stash_clr (sweep_stash_clr)
);
