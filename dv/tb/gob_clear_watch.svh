// CLEAR watch by book registers

class gob_clear_watch;

  gob_env      env;
  semaphore    window;

  // Book registers before and after each watched CLEAR, from the model
  int unsigned old_state[int unsigned];
  int unsigned old_applied[int unsigned];
  int unsigned new_state[int unsigned];
  int unsigned new_applied[int unsigned];

  // Book in BOOK_SEL as the watch last wrote it, or -1 when another command may have written it
  int          selected;

  bit          running[int unsigned];
  bit          applied[int unsigned];
  longint      taken_at[int unsigned];

  function new(gob_env env);
    this.env = env;
    window   = new(1);
    selected = -1;
  endfunction

  // Write BOOK_SEL only when it holds another book, so that polls follow closely
  task select(int unsigned book);
    if (selected != int'(book)) env.csr.write(reg_addr("BOOK_SEL"), book);
    selected = book;
  endtask

  // BOOK_STATE as the model gives it, with REBUILD_STALE only while BUILDING
  function int unsigned model_state(int unsigned book);
    int unsigned state;
    int unsigned epoch;
    bit          flag;
    state = env.model.state_of(book);
    epoch = env.model.epoch_of(book);
    flag  = state == ST_BUILDING && env.model.stale_flag.exists(book) && env.model.stale_flag[book];
    return (state << reg_addr(
        "BOOK_STATE_STATE_SHIFT"
    )) | (epoch << reg_addr(
        "BOOK_STATE_EPOCH_SHIFT"
    )) | (flag ? reg_addr(
        "BOOK_STATE_REBUILD_STALE_MASK"
    ) : 0);
  endfunction

  function string describe(int unsigned applied_count, int unsigned value);
    int unsigned state;
    int unsigned epoch;
    bit          flag;
    state = (value & reg_addr("BOOK_STATE_STATE_MASK")) >> reg_addr("BOOK_STATE_STATE_SHIFT");
    epoch = (value & reg_addr("BOOK_STATE_EPOCH_MASK")) >> reg_addr("BOOK_STATE_EPOCH_SHIFT");
    flag  = (value & reg_addr("BOOK_STATE_REBUILD_STALE_MASK")) != 0;
    return $sformatf(
        "BOOK_APPLIED %0d and state %0d epoch %0d flag %0d", applied_count, state, epoch, flag
    );
  endfunction

  function int active();
    int count;
    count = 0;
    foreach (running[book]) if (running[book]) count++;
    return count;
  endfunction

  function bit pending(int unsigned book);
    return running.exists(book) && running[book] && !applied[book];
  endfunction

  // Send a CLEAR and poll its book in the background until the CLEAR is applied
  task start(int unsigned book, int unsigned locate, int unsigned seq, longint unsigned timestamp,
             int interval, longint limit);
    gob_event_t beat;
    if (running.exists(book) && running[book]) begin
      tb_error($sformatf("book %0d is watched already", book));
    end

    // Take the old values once every earlier beat is in the model, and select the book ahead
    env.feed.wait_done();
    if (active() == 0) selected = -1;
    window.get(1);
    select(book);
    window.put(1);
    old_state[book]   = model_state(book);
    old_applied[book] = env.model.applied_of(book);

    beat              = '0;
    beat.etype        = EV_CLEAR;
    beat.locate       = locate[LOCATE_W-1:0];
    beat.seq          = seq;
    beat.timestamp    = timestamp;
    env.feed.push_beat(beat);
    env.feed.wait_done();
    taken_at[book]    = env.feed.last_accept_any;
    new_state[book]   = model_state(book);
    new_applied[book] = env.model.applied_of(book);
    running[book]     = 1;
    applied[book]     = 0;
    $display("cycle %0d: CLEAR of book %0d taken, watching %s until %s", taken_at[book], book,
             describe(old_applied[book], old_state[book]), describe(new_applied[book],
                                                                    new_state[book]));

    fork
      poll(book, interval, limit);
    join_none
  endtask

  // Read BOOK_APPLIED before BOOK_STATE. A CLEAR changes the count no earlier than the state, so a
  // new count beside the old state is never read, and the old count beside the new state only in
  // the one poll that meets the change.
  task poll(int unsigned book, int interval, longint limit);
    int unsigned count;
    int unsigned state;
    longint      began;
    longint      last_old;
    int          polls;
    bit          state_changed;
    string       shown;
    string       old_text;
    string       new_text;

    polls         = 0;
    state_changed = 0;
    last_old      = taken_at[book];
    while (!applied[book]) begin
      began = env.vif.cycle;
      window.get(1);
      select(book);
      env.csr.read(reg_addr("BOOK_APPLIED"), count);
      env.csr.read(reg_addr("BOOK_STATE"), state);
      window.put(1);
      polls++;

      if (count == old_applied[book] && state == old_state[book] && !state_changed) begin
        last_old = env.vif.cycle;
      end else if (count == old_applied[book] && state == new_state[book] && !state_changed) begin
        state_changed = 1;
        $display("cycle %0d: book %0d shows the CLEAR's state before its count", env.vif.cycle,
                 book);
      end else if (count == new_applied[book] && state == new_state[book]) begin
        applied[book] = 1;
      end else begin
        shown    = describe(count, state);
        old_text = describe(old_applied[book], old_state[book]);
        new_text = describe(new_applied[book], new_state[book]);
        tb_error($sformatf(
                 "book %0d reads %s %0d cycles after its CLEAR, expected %s before it is applied and %s after",
                 book,
                 shown,
                 env.vif.cycle - taken_at[book],
                 old_text,
                 new_text
                 ));
        break;
      end

      if (!applied[book] && env.vif.cycle - taken_at[book] > limit) begin
        tb_error($sformatf(
                 "CLEAR of book %0d not applied %0d cycles after it was taken, book still reads %s",
                 book,
                 limit,
                 describe(
                     count, state
                 )
                 ));
        break;
      end
      while (!applied[book] && env.vif.cycle < began + interval) @(posedge env.vif.clk);
    end

    $display("cycle %0d: CLEAR of book %0d applied %0d to %0d cycles after it was taken, %0d polls",
             env.vif.cycle, book, last_old - taken_at[book], env.vif.cycle - taken_at[book], polls);
    running[book] = 0;
  endtask

  task wait_for(int unsigned book);
    while (running.exists(book) && running[book]) @(posedge env.vif.clk);
  endtask

  // Read one book register with the selection held against the polls
  task read_book(int unsigned book, string name, output int unsigned value);
    window.get(1);
    if (active() == 0) selected = -1;
    select(book);
    env.csr.read(reg_addr(name), value);
    window.put(1);
  endtask

endclass
