// Level sum checker binding

bind gob_top gob_level_sum_chk #(
    .FAR_LEVELS(FAR_LEVELS)
) u_level_sum_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (init_done),
    .slots      (pipe.s),
    .ord_valid  (ord_bus.lvl_valid),
    .ord_side   (ord_bus.side),
    .ord_offset (ord_bus.offset),
    .ord_add    (ord_bus.lvl_add),
    .ord_qty    (ord_bus.lvl_qty),
    .ord_cnt    (ord_bus.lvl_cnt),
    .level_valid(level_bus.valid),
    .old_level  (level_bus.old_level),
    .new_level  (level_bus.new_level),
    .bank0      (u_ordtab.g_bank[0].u_ram.g_flops.mem),
    .bank1      (u_ordtab.g_bank[1].u_ram.g_flops.mem),
    .bank2      (u_ordtab.g_bank[2].u_ram.g_flops.mem),
    .bank3      (u_ordtab.g_bank[3].u_ram.g_flops.mem),
    .stash      (u_ordtab.stash_entries),
    .bid_store  (u_level.g_store[0].u_ram.g_flops.mem),
    .ask_store  (u_level.g_store[1].u_ram.g_flops.mem)
);
