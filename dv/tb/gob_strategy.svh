// Strategy model: output ready, stream rules and update checks

class gob_strategy;

  virtual gob_tb_if           vif;
  gob_update_checker          matcher;
  gob_latency_monitor         latency;

  gob_ready_mode_e            mode;
  int                         duty;
  bit                         deferred;
  gob_received_t              stored                   [$];

  // Stream state
  bit                         armed;
  bit                         previous_valid;
  bit                         previous_taken;
  logic               [511:0] previous_data;
  int unsigned                expect_msg_seq;
  longint                     last_low;
  longint                     last_valid;
  longint                     offer_start;
  int                         reset_cycles;

  // m_axis_tvalid of the last cycles, the latest in bit 0, and whether the output was idle just
  // before the current beat was offered
  logic               [ 31:0] valid_recent;
  bit                         offer_idle;
  bit                         trace;

  // Updates per book side while counting
  bit                         counting;
  int                         sent_count[int unsigned];

  // Output ready fell since reset, the first cycle of the current run of ready cycles, and the
  // last cycle in which an update was taken
  bit                         ready_dropped;
  longint                     ready_since;
  longint                     last_take;

  // Counts
  longint                     received;
  longint                     received_since_reset;

  function new(virtual gob_tb_if vif, gob_update_checker matcher, gob_latency_monitor latency);
    this.vif     = vif;
    this.matcher = matcher;
    this.latency = latency;
    mode         = READY_HIGH;
    duty         = 100;
    last_low     = -1;
    last_valid   = -1;
    ready_since  = -1;
    last_take    = -1;
  endfunction

  // Any ready that can fall ends the direct-path guarantee
  function void set_ready(int encoded);
    if (encoded < 0) mode = READY_HOLD;
    else if (encoded >= 100) mode = READY_HIGH;
    else begin
      mode = READY_RANDOM;
      duty = encoded;
    end
    if (mode != READY_HIGH) latency.disarm(1);
  endfunction

  // An idle run of the output shortly before an offer, which no side that stayed dirty through
  // those cycles allows
  localparam int IDLE_WINDOW = 10;
  localparam int IDLE_RUN = 3;

  function bit idle_before(logic [31:0] recent);
    int run;
    run = 0;
    for (int back = 0; back < IDLE_WINDOW; back++) begin
      run = recent[back] ? 0 : run + 1;
      if (run >= IDLE_RUN) return 1;
    end
    return 0;
  endfunction

  function void reset();
    valid_recent         = '0;
    previous_valid       = 0;
    previous_taken       = 0;
    expect_msg_seq       = 0;
    received_since_reset = 0;
    ready_dropped        = 0;
  endfunction

  task run();
    gob_update_t   update;
    gob_received_t entry;
    int            position;
    bit            ready;

    forever begin
      @(posedge vif.clk);

      if (!vif.rst_n) begin
        // Outputs gated by reset
        reset_cycles++;
        if (vif.m_axis_tvalid !== 1'b0 && armed) begin
          tb_error($sformatf("m_axis_tvalid high in reset cycle %0d", reset_cycles));
        end
        if (vif.s_axis_tready !== 1'b0 && armed) begin
          tb_error($sformatf("s_axis_tready high in reset cycle %0d", reset_cycles));
        end
        if (armed && (vif.s_axil_awready !== 1'b0 || vif.s_axil_wready !== 1'b0
                      || vif.s_axil_arready !== 1'b0)) begin
          tb_error("AXI4-Lite ready high in reset");
        end
        armed          = 1;
        previous_valid = 0;
        previous_taken = 0;
      end else if (armed) begin
        reset_cycles = 0;
        matcher.tick(vif.cycle);

        // Settle the path of the view changes due now
        if (vif.m_axis_tready !== 1'b1) ready_since = -1;
        else if (ready_since < 0) ready_since = vif.cycle;
        latency.tick(vif.cycle, vif.m_axis_tready === 1'b1, ready_since, last_take);
        if ($isunknown(vif.m_axis_tvalid)) tb_error("m_axis_tvalid unknown");

        // Stream rules
        if (previous_valid && !previous_taken) begin
          if (!vif.m_axis_tvalid) tb_error("m_axis_tvalid fell before the beat was taken");
          else if (vif.m_axis_tdata !== previous_data) begin
            tb_error("m_axis_tdata changed before the beat was taken");
          end
        end
        if (vif.m_axis_tvalid) last_valid = vif.cycle;
        if (vif.m_axis_tvalid && !(previous_valid && !previous_taken)) begin
          offer_start = vif.cycle;
          offer_idle  = idle_before(valid_recent);
        end

        // Take one update
        if (vif.m_axis_tvalid && vif.m_axis_tready) begin
          update = vif.m_axis_tdata;
          last_take = vif.cycle;
          received++;
          received_since_reset++;
          if (counting) sent_count[update.book*2+update.side]++;
          if (vif.m_axis_tlast !== 1'b1) tb_error("m_axis_tlast not set");
          if ($isunknown(vif.m_axis_tdata)) tb_error("m_axis_tdata has unknown bits");
          if (update.msg_seq != expect_msg_seq) begin
            tb_error($sformatf("msg_seq %0d, expected %0d", update.msg_seq, expect_msg_seq));
          end
          expect_msg_seq++;
          if (trace) $display("update cycle %0d: %s", vif.cycle, matcher.update_text(update));
          if (deferred) begin
            entry.update = update;
            entry.cycle  = vif.cycle;
            entry.idle   = offer_idle;
            stored.push_back(entry);
          end else begin
            matcher.offer_idle = offer_idle;
            position = matcher.check(update, offer_start);
            if (position >= 0) begin
              latency.note_update(update.book * 2 + update.side, position, vif.cycle, last_low);
            end else if (matcher.late_position >= 0) begin
              latency.excuse(update.book * 2 + update.side, matcher.late_position,
                             matcher.late_index, vif.cycle);
            end
          end
        end
        valid_recent   = {valid_recent[30:0], vif.m_axis_tvalid === 1'b1};
        previous_valid = vif.m_axis_tvalid;
        previous_taken = vif.m_axis_tvalid && vif.m_axis_tready;
        previous_data  = vif.m_axis_tdata;
      end

      // Ready for the next cycle
      case (mode)
        READY_HIGH: ready = 1;
        READY_HOLD: ready = 0;
        default:    ready = ($urandom_range(99) < duty);
      endcase
      vif.m_axis_tready <= ready;
      if (!ready) last_low = vif.cycle + 1;
      if (!ready && vif.rst_n === 1'b1) ready_dropped = 1;
    end
  endtask

endclass
