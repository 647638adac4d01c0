// Recentering checker binding

bind gob_recenter gob_recenter_chk u_recenter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy),
    .unread(unread),
    .book(book),
    .claim_req(claim.claim_req),
    .claim_book(claim.claim_book),
    .claim_gnt(claim.claim_gnt),
    .claim_queue(claim.claim_queue),
    .release_queue(claim.release_queue),
    .slot_req({
      eng.req[gob_pkg::ENG_FAR_PULL],
      eng.req[gob_pkg::ENG_RECENTER1],
      eng.req[gob_pkg::ENG_RECENTER0]
    }),
    .slot_cmd({
      eng.cmd[gob_pkg::ENG_FAR_PULL],
      eng.cmd[gob_pkg::ENG_RECENTER1],
      eng.cmd[gob_pkg::ENG_RECENTER0]
    }),
    .slot_gnt({
      eng.gnt[gob_pkg::ENG_FAR_PULL],
      eng.gnt[gob_pkg::ENG_RECENTER1],
      eng.gnt[gob_pkg::ENG_RECENTER0]
    }),
    .far_req({far_pull.req, far_rc1.req, far_rc0.req}),
    .far_gnt({far_pull.gnt, far_rc1.gnt, far_rc0.gnt}),
    .far_rsp({far_pull.rsp_valid, far_rc1.rsp_valid, far_rc0.rsp_valid}),
    .far_cmd({
      far_pull.op,
      far_pull.offset,
      far_pull.level,
      far_pull.toward_high,
      far_rc1.op,
      far_rc1.offset,
      far_rc1.level,
      far_rc1.toward_high,
      far_rc0.op,
      far_rc0.offset,
      far_rc0.level,
      far_rc0.toward_high
    }),
    .far_book({far_pull.book, far_rc1.book, far_rc0.book}),
    .far_side({far_pull.side, far_rc1.side, far_rc0.side}),
    .far_epoch({far_pull.epoch, far_rc1.epoch, far_rc0.epoch}),
    .trig(rc.trig),
    .trig_jump(rc.trig_jump),
    .slide_done(stat.slide_done),
    .jump_done(stat.jump_done),
    .rc_cycles(stat.rc_cycles),
    .merge_s11    (pipe.s[11].valid && pipe.s[11].kind == gob_pkg::SLOT_ENGINE && pipe.s[11].eng.pull_merge),
    .merge_fill(rc.merge_fill),
    .merge_from(rc.merge_from),
    .fill_window((pipe.s[11].engine == gob_pkg::ENG_RECENTER1) ? wr_win_bucket[1] : wr_win_bucket[0]),
    .merge_level(rc.merge_level),
    .merge_side(pipe.s[11].eng.side),
    .row_read_s10(pipe.s[10].valid && pipe.s[10].kind == gob_pkg::SLOT_ENGINE &&
                  (pipe.s[10].engine == gob_pkg::ENG_RECENTER0 ||
                   pipe.s[10].engine == gob_pkg::ENG_RECENTER1) && pipe.s[10].eng.lvl_re),
    .row_rvalid(lvl.rvalid),
    .stage(pipe.s),
    .st_valid(rc.st_valid),
    .st_best_valid(rc.st_best_valid),
    .st_best(rc.st_best),
    .st_tail_valid(rc.st_tail_valid),
    .st_tail(rc.st_tail),
    .pull_head_kept(u_pull.count == '0 || (u_pull.active_book == u_pull.head_book
                                           && u_pull.active_side == u_pull.head_side
                                           && (!u_pull.merge_asked
                                               || u_pull.scan_side == u_pull.head_side))),
    .pull_merge_asked(u_pull.merge_asked),
    .pull_merge_from(u_pull.merge_from),
    .pull_merge_held(u_pull.merge_held),
    .pull_queued(u_pull.u_queue.queued),
    .pull_entry(u_pull.u_queue.queue),
    .backlog_waiting(u_pull.u_queue.u_backlog.waiting),
    .backlog_push(u_pull.u_queue.u_backlog.push_q),
    .backlog_push_book(u_pull.u_queue.u_backlog.push_entry_q.book),
    .clear_hold(bookst.clear_hold)
);

bind gob_rc_backlog gob_rc_backlog_chk u_backlog_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .push        (push_q),
    .accept      (accept),
    .pop         (pop),
    .head_valid  (head_valid),
    .loaded      (loaded),
    .head_waiting(waiting[head_key]),
    .pair_waiting(waiting[{!head.side, head.book}]),
    .head_pair   (head_pair),
    .stored      (stored),
    .empty       (empty),
    .event_valid (event_valid_q),
    .event_book  (event_book_q),
    .push_book   (push_entry_q.book),
    .tag_pushed  (tag_pushed),
    .tag_book    (tag_book),
    .hold_count  (hold_count),
    .hold_book   (hold_book)
);
