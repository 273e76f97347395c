// Unit testbench of the local interface, ingress and egress
module tb_local_if;
  import kz_pkg::*;

  localparam kz_cfg_t Cfg = KzDefaultCfg;
  localparam int InjectDepth = Cfg.AdaptiveDepth;
  localparam int MaxFlits = 9;
  localparam int LaneA = 0;
  localparam int LaneE = 1;
  localparam int LaneC = 2;
  localparam logic [7:0] Magic = 8'hE5;

  // Header bit positions, taken from the header layout
  localparam int DestLsb = 0;
  localparam int SrcLsb = 12;
  localparam int HopsLsb = 24;
  localparam int PhaseBit = 32;
  localparam int EpochLsb = 33;
  localparam int ControlBit = 37;
  localparam int NeighbourBit = 38;
  localparam int ReinjectBit = 39;
  localparam int CauseLsb = 40;
  localparam int ReservedLsb = 42;
  localparam int PayloadLsb = 48;

  typedef struct {
    logic [DataWidth-1:0] data;
    logic                 first;
    logic                 reinject;
    logic                 last;
  } beat_t;

  typedef struct {
    logic                 head;
    logic                 tail;
    logic                 poison;
    logic                 check_data;
    logic [DataWidth-1:0] data;
  } expected_flit_t;

  typedef struct {
    int                   lane;
    int                   seq;
    int                   length;
    logic                 poisoned;
    logic [DataWidth-1:0] data[MaxFlits];
  } egress_packet_t;

  logic                   clk;
  logic                   rst_n;
  kz_node_cfg_t           node_cfg;
  epoch_t                 epoch;
  kz_axis_in_req_t        ingress_req;
  kz_axis_rsp_t           ingress_rsp;
  kz_axis_out_req_t       egress_req;
  kz_axis_rsp_t           egress_rsp;
  kz_flit_t               inject_flit;
  kz_credit_t             inject_credit;
  kz_flit_t               eject_flit;
  kz_credit_t             eject_credit;
  node_t                  dead_addr;
  logic                   dead;
  kz_local_events_t       events;
  logic                   epoch_change;
  kz_flit_t               mbox_flit;
  logic                   mbox_ready;
  kz_flit_t               mbox_rx_flit;
  logic                   mbox_rx_credit;

  logic                   dead_map[NumNodes];
  int                     errors;
  longint                 cycle;

  assign dead = dead_map[dead_addr];

  kz_local_if #(
    .Cfg(Cfg)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .node_cfg_i     (node_cfg),
    .current_epoch_i(epoch),
    .epoch_change_i (epoch_change),
    .mbox_flit_i    (mbox_flit),
    .mbox_ready_o   (mbox_ready),
    .mbox_rx_flit_o (mbox_rx_flit),
    .mbox_rx_credit_i(mbox_rx_credit),
    .ingress_req_i  (ingress_req),
    .ingress_rsp_o  (ingress_rsp),
    .egress_req_o   (egress_req),
    .egress_rsp_i   (egress_rsp),
    .inject_flit_o  (inject_flit),
    .inject_credit_i(inject_credit),
    .eject_flit_i   (eject_flit),
    .eject_credit_o (eject_credit),
    .dead_addr_o    (dead_addr),
    .dead_i         (dead),
    .events_o       (events)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic logic coin();
    return logic'($urandom_range(1));
  endfunction

  function automatic logic [DataWidth-1:0] random_data();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Ingress model, fed with every accepted beat
  expected_flit_t inject_expected[$];
  logic           model_open;
  logic           model_dropping;
  int             model_written;
  int             model_bad_inject;
  int             model_dead_dest;
  int             model_reinject;

  function automatic void expect_flit(input logic head, input logic tail, input logic poison,
                                      input logic check_data, input logic [DataWidth-1:0] data);
    expected_flit_t flit;
    flit.head = head;
    flit.tail = tail;
    flit.poison = poison;
    flit.check_data = check_data;
    flit.data = data;
    inject_expected.push_back(flit);
  endfunction

  function automatic logic dest_inside(input logic [11:0] dest);
    return ({1'b0, dest[3:0]} < node_cfg.radix_x) && ({1'b0, dest[7:4]} < node_cfg.radix_y) &&
           ({1'b0, dest[11:8]} < node_cfg.radix_z);
  endfunction

  function automatic logic [DataWidth-1:0] filled_head(input beat_t beat);
    logic [DataWidth-1:0] data;
    data = beat.data;
    if (!beat.reinject) begin
      data[SrcLsb+:12] = node_cfg.self;
    end
    data[HopsLsb+:8] = '0;
    data[PhaseBit] = 1'b0;
    data[EpochLsb+:4] = epoch;
    data[ControlBit] = 1'b0;
    data[NeighbourBit] = 1'b0;
    data[ReinjectBit] = beat.reinject;
    data[CauseLsb+:2] = '0;
    data[ReservedLsb+:6] = '0;
    return data;
  endfunction

  function automatic void model_beat(input beat_t beat);
    logic [11:0] dest;
    dest = beat.data[DestLsb+:12];
    if (beat.first) begin
      if (model_open) begin
        expect_flit(1'b0, 1'b1, 1'b1, 1'b0, '0);
        model_bad_inject++;
        model_open = 1'b0;
      end
      model_dropping = 1'b0;
      if (!dest_inside(dest)) begin
        model_bad_inject++;
        model_dropping = !beat.last;
      end else if (dead_map[dest]) begin
        model_dead_dest++;
        model_dropping = !beat.last;
      end else begin
        expect_flit(1'b1, beat.last, 1'b0, 1'b1, filled_head(beat));
        if (beat.reinject) model_reinject++;
        model_open = !beat.last;
        model_written = 1;
      end
    end else if (model_open) begin
      model_written++;
      if (model_written == MaxFlits && !beat.last) begin
        expect_flit(1'b0, 1'b1, 1'b1, 1'b1, beat.data);
        model_bad_inject++;
        model_open = 1'b0;
        model_dropping = 1'b1;
      end else begin
        expect_flit(1'b0, beat.last || model_written == MaxFlits, 1'b0, 1'b1, beat.data);
        model_open = !beat.last && model_written != MaxFlits;
      end
    end else if (model_dropping) begin
      model_dropping = !beat.last;
    end else begin
      model_bad_inject++;
      model_dropping = !beat.last;
    end
  endfunction

  // Accepted beats go to the model in the next cycle, when the router checks them,
  // and only if it is still enabled then. Clearing enable closes the framing.
  beat_t  accepted;
  logic   accepted_valid;
  int     beats_accepted;
  longint last_new_cycle;
  int     last_new_gap;
  int     throttled_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_valid = 1'b0;
      last_new_cycle = -1000;
    end else begin
      if (accepted_valid && node_cfg.enable) model_beat(accepted);
      accepted_valid = 1'b0;
      if (!node_cfg.enable) begin
        model_open = 1'b0;
        model_dropping = 1'b0;
        last_new_cycle = -1000;
      end
      if (ingress_req.tvalid && ingress_rsp.tready) begin
        if (!node_cfg.enable) begin
          fail("ingress beat accepted while disabled");
        end
        accepted.data = ingress_req.tdata;
        accepted.first = ingress_req.tuser.first;
        accepted.reinject = ingress_req.tuser.reinject;
        accepted.last = ingress_req.tlast;
        accepted_valid = 1'b1;
        beats_accepted++;
        // Gap between new local packets during an epoch change, with the gap in
        // force when the previous one was accepted
        if (accepted.first && !accepted.reinject) begin
          if (epoch_change && cycle - last_new_cycle < longint'(last_new_gap))
            fail($sformatf("new packet %0d cycles after the previous one, gap %0d",
                           cycle - last_new_cycle, last_new_gap));
          if (epoch_change && cycle - last_new_cycle < 64) throttled_first++;
          last_new_cycle = cycle;
          last_new_gap = int'(node_cfg.throttle_gap);
        end
      end
    end
  end

  // Local input port, adaptive lane
  int   port_fill;
  int   port_pending;
  int   port_drain_percent;
  int   control_drain_percent;
  logic port_enable_q;
  int   flits_injected;

  function automatic void check_inject(input kz_flit_t flit);
    expected_flit_t expected;
    if (inject_expected.size() == 0) begin
      fail($sformatf("unexpected inject flit head=%0b tail=%0b poison=%0b", flit.head, flit.tail,
                     flit.poison));
      return;
    end
    expected = inject_expected.pop_front();
    if (flit.lane != LaneAdaptive) fail($sformatf("inject lane %0d", flit.lane));
    if (flit.head != expected.head) fail($sformatf("inject head %0b", flit.head));
    if (flit.tail != expected.tail) fail($sformatf("inject tail %0b", flit.tail));
    if (flit.poison != expected.poison) fail($sformatf("inject poison %0b", flit.poison));
    if (!expected.check_data) return;
    if (expected.head) begin
      if (flit.data[DestLsb+:12] != expected.data[DestLsb+:12])
        fail($sformatf("header dest %h, expected %h", flit.data[DestLsb+:12],
                       expected.data[DestLsb+:12]));
      if (flit.data[SrcLsb+:12] != expected.data[SrcLsb+:12])
        fail($sformatf("header src %h, expected %h", flit.data[SrcLsb+:12],
                       expected.data[SrcLsb+:12]));
      if (flit.data[HopsLsb+:8] != expected.data[HopsLsb+:8])
        fail($sformatf("header hops %h", flit.data[HopsLsb+:8]));
      if (flit.data[PhaseBit] != expected.data[PhaseBit]) fail("header phase");
      if (flit.data[EpochLsb+:4] != expected.data[EpochLsb+:4])
        fail($sformatf("header epoch %h, expected %h", flit.data[EpochLsb+:4],
                       expected.data[EpochLsb+:4]));
      if (flit.data[ControlBit] != expected.data[ControlBit]) fail("header control");
      if (flit.data[NeighbourBit] != expected.data[NeighbourBit]) fail("header neighbour");
      if (flit.data[ReinjectBit] != expected.data[ReinjectBit]) fail("header reinject");
      if (flit.data[CauseLsb+:2] != expected.data[CauseLsb+:2]) fail("header eject cause");
      if (flit.data[ReservedLsb+:6] != expected.data[ReservedLsb+:6]) fail("header reserved");
      if (flit.data[DataWidth-1:PayloadLsb] != expected.data[DataWidth-1:PayloadLsb])
        fail("head payload");
    end else if (flit.data != expected.data) begin
      fail("inject body data");
    end
  endfunction

  // Flits arrive from the mailbox on the control lane
  kz_flit_t mbox_sent[$];
  int       control_fill;
  int       control_pending;
  int       mbox_delivered;

  function automatic void check_control(input kz_flit_t flit);
    kz_flit_t expected;
    if (mbox_sent.size() == 0) begin
      fail("control flit on port 0 without a mailbox flit");
      return;
    end
    expected = mbox_sent.pop_front();
    if (!flit.head || !flit.tail || flit.poison) fail("mailbox flit framing");
    if (flit.data != expected.data) fail("mailbox flit data");
    mbox_delivered++;
  endfunction

  // Port 0 takes flits while it is live, one cycle behind enable like the router
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_fill <= 0;
      port_pending <= 0;
      control_fill = 0;
      control_pending = 0;
      port_enable_q <= 1'b0;
      inject_credit <= '0;
    end else begin
      int fill;
      int pending;
      int freed;
      int control_freed;
      fill = port_fill;
      pending = port_pending;
      freed = 0;
      control_freed = 0;
      if (inject_flit.valid && !port_enable_q) fail("flit toward port 0 while it is not live");
      if (inject_flit.valid && port_enable_q && inject_flit.lane == LaneControl) begin
        control_fill++;
        if (control_fill > Cfg.ControlDepth) fail("control lane overflow, a flit without a credit");
        check_control(inject_flit);
      end else if (inject_flit.valid && port_enable_q) begin
        fill++;
        flits_injected++;
        if (fill > InjectDepth) fail("local input port overflow, a flit without a credit");
        check_inject(inject_flit);
      end
      if (fill > 0 && $urandom_range(99) < port_drain_percent) begin
        fill--;
        freed = 1;
      end
      if (control_fill > 0 && $urandom_range(99) < control_drain_percent) begin
        control_fill--;
        control_freed = 1;
      end
      if (inject_credit.credit[LaneAdaptive]) pending--;
      if (inject_credit.credit[LaneControl]) control_pending--;
      if (!node_cfg.enable) begin
        pending = 0;
        control_pending = 0;
      end else if (!port_enable_q) begin
        pending = InjectDepth - fill;
        control_pending = Cfg.ControlDepth - control_fill;
      end else begin
        pending += freed;
        control_pending += control_freed;
      end
      port_fill <= fill;
      port_pending <= pending;
      port_enable_q <= node_cfg.enable;
      inject_credit.credit <= '0;
      inject_credit.credit[LaneAdaptive] <= node_cfg.enable && pending > 0;
      inject_credit.credit[LaneControl] <= node_cfg.enable && control_pending > 0;
    end
  end

  // Mailbox TX: a flit is held until it is taken, then a random pause
  int   mbox_send_percent;
  int   mbox_credits;
  int   mbox_waiting;
  int   mbox_taken;

  always @(negedge clk) begin
    if (!mbox_flit.valid && $urandom_range(99) < mbox_send_percent) begin
      mbox_flit = '0;
      mbox_flit.valid = 1'b1;
      mbox_flit.lane = LaneControl;
      mbox_flit.head = 1'b1;
      mbox_flit.tail = 1'b1;
      mbox_flit.data = random_data();
    end
  end

  // Credits the ingress holds for the control lane, as the testbench counts them.
  // With a credit held the flit must be taken within three cycles.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbox_credits = 0;
      mbox_waiting = 0;
    end else begin
      if (mbox_ready) begin
        if (!mbox_flit.valid) fail("mbox_ready_o without a mailbox flit");
        if (mbox_credits == 0) fail("mailbox flit taken without a control credit");
        mbox_sent.push_back(mbox_flit);
        mbox_taken++;
        mbox_credits--;
        mbox_waiting = 0;
        mbox_flit.valid <= 1'b0;
      end else if (mbox_flit.valid && node_cfg.enable && mbox_credits > 0) begin
        mbox_waiting++;
        if (mbox_waiting > 3) fail($sformatf("mailbox flit waits %0d cycles", mbox_waiting));
      end
      if (!node_cfg.enable) mbox_credits = 0;
      else mbox_credits += int'(inject_credit.credit[LaneControl]);
      if (mbox_credits > Cfg.ControlDepth) fail("control credits above the lane depth");
    end
  end

  // A taken mailbox flit is the next flit toward port 0, so no ingress flit was written with it
  logic mbox_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbox_ready_q <= 1'b0;
    end else begin
      if (mbox_ready_q && !(inject_flit.valid && inject_flit.lane == LaneControl))
        fail("taken mailbox flit is not the next flit toward port 0");
      mbox_ready_q <= mbox_ready;
    end
  end

  // Ingress driver
  int gap_percent;

  task automatic drive_idle();
    ingress_req.tvalid = 1'b0;
    ingress_req.tdata = random_data();
    ingress_req.tlast = coin();
    ingress_req.tuser = kz_axis_in_user_t'($urandom_range(3));
  endtask

  task automatic send_beat(input beat_t beat);
    node_t address;
    logic ready;
    while ($urandom_range(99) < gap_percent) begin
      @(negedge clk);
      drive_idle();
    end
    address = dead_addr;
    ingress_req.tvalid = 1'b1;
    ingress_req.tdata = beat.data;
    ingress_req.tlast = beat.last;
    ingress_req.tuser.first = beat.first;
    ingress_req.tuser.reinject = beat.reinject;
    #1;
    if (dead_addr != address) fail("bitmap address follows the AXI pins in the same cycle");
    forever begin
      ready = ingress_rsp.tready;
      @(posedge clk);
      @(negedge clk);
      if (ready) break;
      #1;
    end
    drive_idle();
  endtask

  task automatic send_beats(input beat_t beats[$]);
    foreach (beats[i]) send_beat(beats[i]);
  endtask

  // A node inside the radices and alive, or a node with a coordinate outside them
  function automatic logic [11:0] pick_dest(input logic outside, input logic want_dead);
    logic [11:0] dest;
    for (int tries = 0; tries < 100000; tries++) begin
      dest = 12'($urandom());
      if (outside == dest_inside(dest)) continue;
      if (!outside && (dead_map[dest] != want_dead)) continue;
      return dest;
    end
    fail("no destination found for the request");
    return '0;
  endfunction

  // Outside the radices where possible, dead otherwise
  function automatic logic [11:0] refused_dest();
    if (dest_inside(12'hFFF)) return pick_dest(1'b0, 1'b1);
    return pick_dest(1'b1, 1'b0);
  endfunction

  function automatic void make_packet(ref beat_t beats[$], input int length,
                                      input logic [11:0] dest, input logic reinject,
                                      input logic with_last);
    beat_t beat;
    for (int i = 0; i < length; i++) begin
      beat.data = random_data();
      beat.first = i == 0;
      beat.reinject = (i == 0) ? reinject : logic'(coin());
      beat.last = with_last && (i == length - 1);
      if (i == 0) beat.data[DestLsb+:12] = dest;
      beats.push_back(beat);
    end
  endfunction

  function automatic void make_fragment(ref beat_t beats[$], input int length);
    beat_t beat;
    for (int i = 0; i < length; i++) begin
      beat.data = random_data();
      beat.first = 1'b0;
      beat.reinject = coin();
      beat.last = i == length - 1;
      beats.push_back(beat);
    end
  endfunction

  // Random traffic with every kind of malformed packet
  int count_normal;
  int count_overlong;
  int count_outside;
  int count_dead;
  int count_headless;
  int count_cut;

  task automatic ingress_random(input int packets);
    beat_t beats[$];
    int kind;
    for (int p = 0; p < packets; p++) begin
      beats.delete();
      kind = $urandom_range(99);
      if (kind < 55) begin
        make_packet(beats, $urandom_range(MaxFlits, 1), pick_dest(1'b0, 1'b0), coin(),
                    1'b1);
        count_normal++;
      end else if (kind < 63) begin
        make_packet(beats, $urandom_range(MaxFlits + 4, MaxFlits + 1), pick_dest(1'b0, 1'b0),
                    coin(), 1'b1);
        count_overlong++;
      end else if (kind < 71 && !dest_inside(12'hFFF)) begin
        make_packet(beats, $urandom_range(4, 1), pick_dest(1'b1, 1'b0), coin(), 1'b1);
        count_outside++;
      end else if (kind < 79) begin
        make_packet(beats, $urandom_range(4, 1), pick_dest(1'b0, 1'b1), coin(), 1'b1);
        count_dead++;
      end else if (kind < 86) begin
        make_fragment(beats, $urandom_range(3, 1));
        count_headless++;
      end else if (kind < 94) begin
        // Cut short, the next packet's first beat closes it
        make_packet(beats, $urandom_range(MaxFlits - 1, 1), pick_dest(1'b0, 1'b0),
                    coin(), 1'b0);
        make_packet(beats, $urandom_range(MaxFlits, 1), pick_dest(1'b0, 1'b0), coin(),
                    1'b1);
        count_cut++;
      end else begin
        make_packet(beats, $urandom_range(MaxFlits, 1), pick_dest(1'b0, 1'b0), 1'b1, 1'b1);
        count_normal++;
      end
      send_beats(beats);
    end
  endtask

  // Waits until every accepted beat has left and the events have been seen
  task automatic ingress_settle();
    repeat (8) @(negedge clk);
    while (inject_expected.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    while (mbox_sent.size() != 0) @(negedge clk);
  endtask

  int seen_bad_inject;
  int seen_dead_dest;
  int seen_poison_drop;
  int seen_reinject;

  always @(posedge clk) begin
    if (rst_n) begin
      seen_bad_inject += int'(events.bad_inject);
      seen_dead_dest += int'(events.dead_dest);
      seen_poison_drop += int'(events.poison_drop);
      seen_reinject += int'(events.reinject);
    end
  end

  task automatic check_ingress_counts(input string phase);
    if (inject_expected.size() != 0)
      fail($sformatf("%s: %0d inject flits never written", phase, inject_expected.size()));
    if (seen_bad_inject != model_bad_inject)
      fail($sformatf("%s: bad_inject %0d, expected %0d", phase, seen_bad_inject,
                     model_bad_inject));
    if (seen_dead_dest != model_dead_dest)
      fail($sformatf("%s: dead_dest %0d, expected %0d", phase, seen_dead_dest, model_dead_dest));
    if (seen_reinject != model_reinject)
      fail($sformatf("%s: reinject %0d, expected %0d", phase, seen_reinject, model_reinject));
    if (mbox_sent.size() != 0)
      fail($sformatf("%s: %0d mailbox flits taken but never written", phase, mbox_sent.size()));
  endtask

  // Node 0 stays alive and node 1 is dead, so both kinds exist at any radix above 1
  task automatic random_bitmap(input int percent);
    foreach (dead_map[n]) dead_map[n] = $urandom_range(99) < percent;
    dead_map[0] = 1'b0;
    dead_map[1] = 1'b1;
  endtask

  task automatic set_radix(input int x, input int y, input int z);
    node_cfg.radix_x = radix_t'(x);
    node_cfg.radix_y = radix_t'(y);
    node_cfg.radix_z = radix_t'(z);
  endtask

  // Directed cases, each checked against the model
  task automatic ingress_directed();
    beat_t beats[$];

    // One-beat packet, then a full nine-beat packet
    make_packet(beats, 1, pick_dest(1'b0, 1'b0), 1'b0, 1'b1);
    make_packet(beats, MaxFlits, pick_dest(1'b0, 1'b0), 1'b0, 1'b1);
    // Ten beats: the ninth is a poisoned tail, the tenth is dropped
    make_packet(beats, MaxFlits + 1, pick_dest(1'b0, 1'b0), 1'b0, 1'b1);
    // Overlong packet right after an overlong packet
    make_packet(beats, MaxFlits + 3, pick_dest(1'b0, 1'b0), 1'b1, 1'b1);
    make_packet(beats, MaxFlits + 1, pick_dest(1'b0, 1'b0), 1'b0, 1'b1);
    // First beat while open, twice in a row, then a one-beat close
    make_packet(beats, 3, pick_dest(1'b0, 1'b0), 1'b0, 1'b0);
    make_packet(beats, 1, pick_dest(1'b0, 1'b0), 1'b0, 1'b0);
    make_packet(beats, 2, pick_dest(1'b0, 1'b0), 1'b1, 1'b1);
    // Eight beats open, then a first beat
    make_packet(beats, MaxFlits - 1, pick_dest(1'b0, 1'b0), 1'b0, 1'b0);
    make_packet(beats, 1, pick_dest(1'b0, 1'b0), 1'b0, 1'b1);
    // Headless beats, then a dropped packet whose tail is followed by headless beats
    make_fragment(beats, 1);
    make_fragment(beats, 4);
    make_packet(beats, 3, refused_dest(), 1'b0, 1'b1);
    make_fragment(beats, 2);
    make_packet(beats, 2, pick_dest(1'b0, 1'b1), 1'b0, 1'b1);
    // A first beat while dropping starts a new packet without a poisoned tail
    make_packet(beats, 3, pick_dest(1'b0, 1'b1), 1'b0, 1'b0);
    make_packet(beats, 2, pick_dest(1'b0, 1'b0), 1'b0, 1'b1);
    make_packet(beats, MaxFlits + 2, pick_dest(1'b0, 1'b0), 1'b0, 1'b0);
    make_packet(beats, 1, pick_dest(1'b0, 1'b0), 1'b0, 1'b1);
    send_beats(beats);
  endtask

  // Each coordinate at its radix (outside) and one below it (inside), the others inside
  task automatic ingress_boundaries();
    beat_t beats[$];
    logic [11:0] dest;
    int radix[3];
    radix = '{int'(node_cfg.radix_x), int'(node_cfg.radix_y), int'(node_cfg.radix_z)};
    for (int dim = 0; dim < 3; dim++) begin
      for (int above = 0; above < 2; above++) begin
        if (above == 1 && radix[dim] == 16) continue;
        dest = 12'(0);
        for (int other = 0; other < 3; other++) dest[other*4+:4] = 4'(radix[other] - 1);
        dest[dim*4+:4] = 4'(radix[dim] - 1 + above);
        dead_map[dest] = 1'b0;
        make_packet(beats, $urandom_range(3, 1), dest, 1'b0, 1'b1);
      end
    end
    send_beats(beats);
  endtask

  // Reset in the middle of a packet, then the rest of that packet
  task automatic ingress_reset_case(input logic keep_enable);
    beat_t beats[$];
    beat_t rest[$];
    int split;
    int gap;
    make_packet(beats, 7, pick_dest(1'b0, 1'b0), 1'b0, 1'b1);
    split = 3;
    while (beats.size() > split) rest.push_front(beats.pop_back());
    send_beats(beats);
    ingress_settle();
    check_ingress_counts("before reset");

    @(negedge clk);
    rst_n = 1'b0;
    node_cfg.enable = keep_enable;
    model_open = 1'b0;
    model_dropping = 1'b0;
    inject_expected.delete();
    mbox_sent.delete();
    // The sender does not see the reset and offers its next beat
    ingress_req.tvalid = 1'b1;
    ingress_req.tdata = rest[0].data;
    ingress_req.tlast = rest[0].last;
    ingress_req.tuser.first = rest[0].first;
    ingress_req.tuser.reinject = rest[0].reinject;
    #1;
    if (ingress_rsp.tready) fail("TREADY high in reset");
    repeat (3) begin
      @(negedge clk);
      if (ingress_rsp.tready) fail("TREADY high in reset");
    end
    rst_n = 1'b1;
    if (!keep_enable) begin
      repeat (5) begin
        @(negedge clk);
        if (ingress_rsp.tready) fail("TREADY high while disabled");
      end
      node_cfg.enable = 1'b1;
    end
    // The offered beat stays valid until it is taken
    gap = gap_percent;
    gap_percent = 0;
    send_beat(rest.pop_front());
    gap_percent = gap;
    send_beats(rest);
    beats.delete();
    make_packet(beats, 4, pick_dest(1'b0, 1'b0), 1'b0, 1'b1);
    make_packet(beats, 1, pick_dest(1'b0, 1'b0), 1'b1, 1'b1);
    send_beats(beats);
    ingress_settle();
  endtask

  // Accept cycles of first beats, for the throttle cases
  longint first_cycles[$];

  always @(posedge clk) begin
    if (rst_n && ingress_req.tvalid && ingress_rsp.tready && ingress_req.tuser.first)
      first_cycles.push_back(cycle);
  end

  // One-beat packets back to back, new or reinjected; returns the accept spacing
  task automatic send_singles(input int count, input logic reinject, ref longint spacing[$]);
    beat_t beats[$];
    int gap;
    for (int i = 0; i < count; i++) make_packet(beats, 1, pick_dest(1'b0, 1'b0), reinject, 1'b1);
    first_cycles.delete();
    gap = gap_percent;
    gap_percent = 0;
    send_beats(beats);
    gap_percent = gap;
    spacing.delete();
    for (int i = 1; i < first_cycles.size(); i++)
      spacing.push_back(first_cycles[i] - first_cycles[i-1]);
  endtask

  function automatic void expect_spacing(input string name, input longint spacing[$],
                                         input longint expected);
    foreach (spacing[i])
      if (spacing[i] != expected)
        fail($sformatf("%s: first beats %0d cycles apart, expected %0d", name, spacing[i],
                       expected));
  endfunction

  // The gap between new packets during a change, and the packets it leaves alone
  task automatic throttle_directed();
    longint spacing[$];
    int gaps[5];
    int mbox;
    mbox = mbox_send_percent;
    mbox_send_percent = 0;
    port_drain_percent = 100;
    ingress_settle();

    // Without a change, and with a gap of 0, new packets go every cycle
    node_cfg.throttle_gap = 6'd12;
    epoch_change = 1'b0;
    send_singles(8, 1'b0, spacing);
    expect_spacing("no change", spacing, 1);
    epoch_change = 1'b1;
    node_cfg.throttle_gap = 6'd0;
    send_singles(8, 1'b0, spacing);
    expect_spacing("gap 0", spacing, 1);
    ingress_settle();

    // Every gap value that fits a short run
    gaps = '{1, 2, 5, 12, 63};
    foreach (gaps[i]) begin
      int gap_value;
      gap_value = gaps[i];
      repeat (70) @(negedge clk);
      node_cfg.throttle_gap = 6'(gap_value);
      send_singles(5, 1'b0, spacing);
      expect_spacing($sformatf("gap %0d", gap_value), spacing, gap_value);
      ingress_settle();
    end

    // Reinjected packets pass during the gap and do not restart it
    node_cfg.throttle_gap = 6'd20;
    repeat (30) @(negedge clk);
    send_singles(1, 1'b0, spacing);
    send_singles(6, 1'b1, spacing);
    expect_spacing("reinjected", spacing, 1);
    send_singles(2, 1'b0, spacing);
    expect_spacing("after reinjected", spacing, 20);
    ingress_settle();

    // The mailbox passes during the gap
    mbox_send_percent = 100;
    send_singles(4, 1'b0, spacing);
    expect_spacing("with the mailbox", spacing, 20);
    ingress_settle();
    check_ingress_counts("throttle");
    mbox_send_percent = mbox;
    epoch_change = 1'b0;
  endtask

  // Enable cleared in the middle of packets: the rest of an open packet is dropped
  // after enable returns, and the next packet starts clean
  task automatic enable_clear_case(input int rounds);
    beat_t beats[$];
    for (int round = 0; round < rounds; round++) begin
      fork
        begin
          beats.delete();
          for (int p = 0; p < 6; p++)
            make_packet(beats, $urandom_range(MaxFlits, 1), pick_dest(1'b0, 1'b0), coin(), 1'b1);
          send_beats(beats);
        end
        begin
          repeat ($urandom_range(30, 2)) @(negedge clk);
          node_cfg.enable = 1'b0;
          repeat ($urandom_range(6, 1)) @(negedge clk);
          node_cfg.enable = 1'b1;
        end
      join
      beats.delete();
      make_packet(beats, 3, pick_dest(1'b0, 1'b0), 1'b0, 1'b1);
      send_beats(beats);
      ingress_settle();
      check_ingress_counts($sformatf("enable cleared, round %0d", round));
    end
  endtask

  // TREADY rules outside the driver
  always @(negedge clk) begin
    #1;
    if (rst_n && !node_cfg.enable && ingress_rsp.tready) fail("TREADY high while disabled");
  end

  // Egress side
  kz_flit_t       egress_todo      [NumLanes][$];
  kz_flit_t       rx_expected      [$];
  egress_packet_t egress_expected  [NumLanes][$];
  longint         tail_cycle       [int];
  int             egress_seq       [NumLanes];
  int             egress_credits   [NumLanes];
  int             egress_sent      [NumLanes];
  int             egress_send_percent;
  int             egress_ready_percent;
  int             egress_poisoned;
  int             egress_delivered;
  int             egress_order     [$];

  function automatic int egress_depth(input int lane);
    if (lane == LaneA) return Cfg.EgressAdaptiveDepth;
    if (lane == LaneE) return Cfg.EgressEscapeDepth;
    return Cfg.MailboxDepth;
  endfunction

  function automatic int packet_key(input int lane, input int seq);
    return lane * 65536 + seq;
  endfunction

  function automatic void egress_make(input int lane, input int length, input logic poison,
                                      input logic to_self);
    egress_packet_t packet;
    kz_flit_t flit;
    int poison_at;
    packet.lane = lane;
    packet.seq = egress_seq[lane]++;
    packet.length = length;
    packet.poisoned = poison;
    poison_at = poison ? $urandom_range(length - 1) : -1;
    if (poison && coin()) poison_at = length - 1;
    for (int i = 0; i < length; i++) begin
      flit = '0;
      flit.valid = 1'b1;
      flit.lane = lane_e'(lane);
      flit.head = i == 0;
      flit.tail = i == length - 1;
      flit.poison = i == poison_at;
      flit.data = random_data();
      flit.data[127:120] = Magic;
      flit.data[119:118] = 2'(lane);
      flit.data[117:102] = 16'(packet.seq);
      flit.data[101:98] = 4'(i);
      if (i == 0) begin
        flit.data[DestLsb+:12] = to_self ? node_cfg.self : 12'($urandom());
        if (!to_self && flit.data[DestLsb+:12] == node_cfg.self) flit.data[DestLsb] ^= 1'b1;
        flit.data[CauseLsb+:2] = 2'($urandom_range(2));
      end
      packet.data[i] = flit.data;
      egress_todo[lane].push_back(flit);
      if (lane == LaneC) rx_expected.push_back(flit);
    end
    if (lane != LaneC) begin
      egress_expected[lane].push_back(packet);
      if (poison) egress_poisoned++;
    end
  endfunction

  function automatic void egress_make_random(input int lane);
    int length;
    length = (lane == LaneC) ? 1 : $urandom_range(MaxFlits, 1);
    egress_make(lane, length, $urandom_range(99) < 12, coin());
  endfunction

  // Output port 0: a grant takes a credit and the flit reaches the pins two cycles later,
  // like the allocator and the output register. Port 0 sends in a cycle only when enable was
  // set in the cycle before, so egress sees no flit while its registered enable is low.
  kz_flit_t egress_pipe;
  int       open_seq        [NumLanes];
  int       open_flits      [NumLanes];
  int       egress_cut      [NumLanes];
  int       egress_cut_empty[NumLanes];

  function automatic void egress_deliver(input kz_flit_t flit);
    int lane;
    lane = int'(flit.lane);
    if (flit.tail) tail_cycle[packet_key(lane, int'(flit.data[117:102]))] = cycle;
    if (lane == LaneC) return;
    if (flit.tail) begin
      open_seq[lane]   = -1;
      open_flits[lane] = 0;
    end else begin
      open_flits[lane]++;
    end
  endfunction

  // A cut packet with flits on egress is dropped there as poisoned. One with none never
  // shows and is not counted, because the router drains it before egress.
  function automatic void egress_cut_packet(input int lane, input int seq, input logic reached);
    for (int i = 0; i < egress_expected[lane].size(); i++) begin
      if (egress_expected[lane][i].seq != seq) continue;
      if (reached) begin
        if (!egress_expected[lane][i].poisoned) egress_poisoned++;
        egress_expected[lane][i].poisoned = 1'b1;
        egress_cut[lane]++;
      end else begin
        if (egress_expected[lane][i].poisoned) egress_poisoned--;
        egress_expected[lane].delete(i);
        egress_cut_empty[lane]++;
      end
      return;
    end
    fail($sformatf("cut packet %0d of lane %0d not expected", seq, lane));
  endfunction

  // Port stopped: the flit in flight is lost and the rest of each open packet is drained
  function automatic void egress_stop();
    for (int l = 0; l < NumLanes; l++) begin
      if (l == LaneC || open_seq[l] < 0) continue;
      while (egress_todo[l].size() > 0 && !egress_todo[l][0].head) begin
        void'(egress_todo[l].pop_front());
      end
      egress_cut_packet(l, open_seq[l], open_flits[l] > 0);
      open_seq[l]   = -1;
      open_flits[l] = 0;
    end
    if (egress_pipe.valid && egress_pipe.lane == LaneControl) begin
      foreach (rx_expected[i]) begin
        if (rx_expected[i].data == egress_pipe.data) begin
          rx_expected.delete(i);
          break;
        end
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eject_flit <= '0;
      egress_pipe = '0;
      foreach (egress_credits[l]) egress_credits[l] = 0;
      foreach (open_seq[l]) open_seq[l] = -1;
      foreach (open_flits[l]) open_flits[l] = 0;
    end else begin
      int choices[$];
      int lane;
      kz_flit_t flit;

      if (eject_credit.credit != '0 && !node_cfg.enable) fail("egress credit while disabled");

      // Output register, blanked when the port has stopped
      flit = egress_pipe;
      if (node_cfg.enable && flit.valid) egress_deliver(flit);
      else flit.valid = 1'b0;
      eject_flit <= flit;

      // Grant
      choices.delete();
      lane = -1;
      if (node_cfg.enable) begin
        for (int l = 0; l < NumLanes; l++) begin
          if (egress_credits[l] > 0 && egress_todo[l].size() > 0) choices.push_back(l);
        end
      end else begin
        egress_stop();
      end
      if (choices.size() > 0 && $urandom_range(99) < egress_send_percent) begin
        lane = choices[$urandom_range(choices.size() - 1)];
      end

      // Credits
      for (int l = 0; l < NumLanes; l++) begin
        if (!node_cfg.enable) begin
          egress_credits[l] = 0;
        end else begin
          egress_credits[l] += int'(eject_credit.credit[l]) - int'(l == lane);
        end
        if (egress_credits[l] > egress_depth(l)) begin
          fail($sformatf("egress lane %0d advertised %0d credits", l, egress_credits[l]));
        end
      end

      // Crossbar
      if (lane >= 0) begin
        flit = egress_todo[lane].pop_front();
        egress_sent[lane]++;
        if (flit.head && lane != LaneC) begin
          open_seq[lane]   = int'(flit.data[117:102]);
          open_flits[lane] = 0;
        end
      end else begin
        flit = '0;
        flit.data = random_data();
      end
      egress_pipe = flit;
    end
  end

  // Mailbox RX: control-lane flits of port 0 arrive here unchanged, in order, and its
  // free slots are that lane's credits, loaded when the router is enabled
  int       rx_fill;
  int       rx_pending;
  int       rx_pop_percent;
  int       rx_received;
  logic     rx_enable_q;
  logic     rx_credit_q;

  assign mbox_rx_credit = rx_credit_q && node_cfg.enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_fill = 0;
      rx_pending = 0;
      rx_enable_q = 1'b0;
      rx_credit_q <= 1'b0;
    end else begin
      int popped;
      if (mbox_rx_flit.valid != (eject_flit.valid && eject_flit.lane == LaneControl))
        fail("mbox_rx_flit_o does not follow the control lane of port 0");
      if (eject_credit.credit[LaneC] != mbox_rx_credit)
        fail("control-lane credit of port 0 does not come from the mailbox");
      if (mbox_rx_flit.valid) begin
        if (rx_expected.size() == 0) begin
          fail("unexpected flit toward the mailbox");
        end else if (mbox_rx_flit != rx_expected[0]) begin
          fail("flit toward the mailbox differs from the one sent");
          void'(rx_expected.pop_front());
        end else begin
          void'(rx_expected.pop_front());
        end
        rx_fill++;
        rx_received++;
        if (rx_fill > Cfg.MailboxDepth) fail("mailbox RX overflow, a flit without a credit");
      end
      popped = 0;
      if (rx_fill > 0 && $urandom_range(99) < rx_pop_percent) begin
        rx_fill--;
        popped = 1;
      end
      if (!node_cfg.enable) rx_pending = 0;
      else if (!rx_enable_q) rx_pending = Cfg.MailboxDepth - rx_fill;
      else rx_pending += popped;
      rx_credit_q <= node_cfg.enable && rx_pending > 0;
      if (node_cfg.enable && rx_pending > 0) rx_pending--;
      rx_enable_q = node_cfg.enable;
    end
  end

  // Sink with random TREADY
  always @(negedge clk) begin
    egress_rsp.tready <= $urandom_range(99) < egress_ready_percent;
  end

  logic           sink_in_packet;
  logic           sink_stalled;
  kz_axis_out_req_t sink_last;
  egress_packet_t sink_packet;
  int             sink_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      sink_in_packet = 1'b0;
      sink_stalled = 1'b0;
    end else begin
      if (sink_stalled) begin
        if (!egress_req.tvalid) fail("egress TVALID dropped before TREADY");
        else if (egress_req.tdata != sink_last.tdata || egress_req.tlast != sink_last.tlast ||
                 egress_req.tuser != sink_last.tuser)
          fail("egress beat changed before TREADY");
      end
      if (sink_in_packet && !egress_req.tvalid) fail("egress packet does not stream whole");
      if (egress_req.tvalid && !sink_in_packet && !sink_stalled) begin
        egress_start_packet();
      end
      if (egress_req.tvalid) begin
        egress_check_beat();
      end
      if (egress_req.tvalid && egress_rsp.tready) begin
        sink_beat++;
        sink_in_packet = !egress_req.tlast;
        if (egress_req.tlast) begin
          egress_delivered++;
          egress_order.push_back(sink_packet.lane);
        end
      end
      sink_stalled = egress_req.tvalid && !egress_rsp.tready;
      sink_last = egress_req;
    end
  end

  // A new packet is presented: it must be the oldest unpoisoned one of its lane
  function automatic void egress_start_packet();
    int lane;
    int seq;
    egress_packet_t packet;
    sink_beat = 0;
    if (egress_req.tdata[127:120] != Magic) begin
      fail("egress packet without a tag");
      return;
    end
    lane = int'(egress_req.tdata[119:118]);
    seq = int'(egress_req.tdata[117:102]);
    if (lane >= NumLanes || egress_expected[lane].size() == 0) begin
      fail($sformatf("egress packet of lane %0d not expected", lane));
      return;
    end
    forever begin
      packet = egress_expected[lane].pop_front();
      if (packet.seq == seq) break;
      if (!packet.poisoned) begin
        fail($sformatf("egress lane %0d packet %0d lost or out of order", lane, packet.seq));
      end
      if (egress_expected[lane].size() == 0) begin
        fail($sformatf("egress lane %0d packet %0d not expected", lane, seq));
        return;
      end
    end
    if (packet.poisoned) fail($sformatf("poisoned packet %0d of lane %0d presented", seq, lane));
    if (!tail_cycle.exists(packet_key(lane, seq)) ||
        cycle < tail_cycle[packet_key(lane, seq)] + 2)
      fail($sformatf("egress packet %0d of lane %0d presented before its tail was buffered", seq,
                     lane));
    sink_packet = packet;
  endfunction

  function automatic void egress_check_beat();
    logic [DataWidth-1:0] head;
    if (sink_beat >= sink_packet.length) begin
      fail("egress packet longer than sent");
      return;
    end
    head = sink_packet.data[0];
    if (egress_req.tdata != sink_packet.data[sink_beat]) fail("egress data");
    if (egress_req.tlast != (sink_beat == sink_packet.length - 1)) fail("egress TLAST");
    if (egress_req.tuser.first != (sink_beat == 0)) fail("egress TUSER first");
    if (egress_req.tuser.reinject != (head[DestLsb+:12] != node_cfg.self))
      fail("egress TUSER reinject");
    if (egress_req.tuser.cause != eject_cause_e'(head[CauseLsb+:2])) fail("egress TUSER cause");
    if (egress_req.tuser.control != (sink_packet.lane == LaneC)) fail("egress TUSER control");
  endfunction

  // Waits until every unpoisoned packet has been delivered and the credits are back
  function automatic int egress_waiting();
    int waiting;
    waiting = 0;
    for (int l = 0; l < NumLanes; l++) begin
      waiting += egress_todo[l].size();
      for (int i = 0; i < egress_expected[l].size(); i++)
        waiting += int'(!egress_expected[l][i].poisoned);
    end
    return waiting + rx_expected.size();
  endfunction

  task automatic egress_settle();
    int limit;
    limit = 50000;
    while (egress_waiting() != 0 && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) fail("egress traffic does not drain");
    repeat (40) @(negedge clk);
  endtask

  task automatic check_egress_final(input string phase);
    for (int l = 0; l < NumLanes; l++) begin
      for (int i = 0; i < egress_expected[l].size(); i++) begin
        if (!egress_expected[l][i].poisoned)
          fail($sformatf("%s: egress lane %0d packet %0d never delivered", phase, l,
                         egress_expected[l][i].seq));
      end
      if (node_cfg.enable && egress_credits[l] != egress_depth(l))
        fail($sformatf("%s: egress lane %0d holds %0d credits after drain, expected %0d", phase,
                       l, egress_credits[l], egress_depth(l)));
    end
    if (seen_poison_drop != egress_poisoned)
      fail($sformatf("%s: poison_drop %0d, expected %0d", phase, seen_poison_drop,
                     egress_poisoned));
  endtask

  function automatic void egress_flush_poisoned();
    for (int l = 0; l < NumLanes; l++) begin
      while (egress_expected[l].size() > 0 && egress_expected[l][0].poisoned)
        void'(egress_expected[l].pop_front());
    end
  endfunction

  // Complete packets on every lane while the sink stalls, then round-robin order
  task automatic egress_round_robin();
    int expected_order[$];
    egress_ready_percent = 0;
    egress_send_percent = 100;
    egress_order.delete();
    egress_make(LaneA, 3, 1'b0, 1'b1);
    repeat (10) @(negedge clk);
    egress_make(LaneE, 2, 1'b0, 1'b0);
    egress_make(LaneC, 1, 1'b0, 1'b1);
    egress_make(LaneA, 1, 1'b0, 1'b0);
    egress_make(LaneE, 4, 1'b0, 1'b1);
    egress_make(LaneA, 2, 1'b0, 1'b1);
    repeat (30) @(negedge clk);
    egress_ready_percent = 100;
    egress_settle();
    expected_order = '{LaneA, LaneE, LaneA, LaneE, LaneA};
    if (egress_order.size() != expected_order.size()) begin
      fail($sformatf("egress round robin delivered %0d packets", egress_order.size()));
    end else begin
      foreach (expected_order[i]) begin
        if (egress_order[i] != expected_order[i])
          fail($sformatf("egress packet %0d came from lane %0d, expected lane %0d", i,
                         egress_order[i], expected_order[i]));
      end
    end
  endtask

  // Port 0 stops while the crossbar holds flit number reached (from 0) of a nine-flit packet,
  // so egress holds the flits before it. The packet is dropped whole, then whole packets fill the lane
  // with the sink stalled, which needs every slot of the cut packet back.
  task automatic egress_cut_case(input int lane, input int reached);
    int poison_before;
    int delivered_before;
    int seq;
    int fill;
    int packets;
    int limit;
    egress_settle();
    egress_send_percent = 100;
    egress_ready_percent = 100;
    poison_before = seen_poison_drop;
    delivered_before = egress_delivered;

    // Cut
    seq = egress_seq[lane];
    egress_make(lane, MaxFlits, 1'b0, coin());
    limit = 1000;
    while (!(egress_pipe.valid && int'(egress_pipe.lane) == lane &&
             int'(egress_pipe.data[117:102]) == seq && int'(egress_pipe.data[101:98]) == reached) &&
           limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0)
      fail($sformatf("lane %0d: flit %0d of the packet to cut never sent", lane, reached));
    node_cfg.enable = 1'b0;
    repeat ($urandom_range(4, 2)) @(negedge clk);
    node_cfg.enable = 1'b1;

    // Refill
    egress_ready_percent = 0;
    packets = 0;
    for (fill = egress_depth(lane); fill > 0; fill -= MaxFlits) begin
      egress_make(lane, (fill < MaxFlits) ? fill : MaxFlits, 1'b0, coin());
      packets++;
    end
    limit = 300;
    while (egress_todo[lane].size() != 0 && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (egress_todo[lane].size() != 0)
      fail($sformatf("lane %0d takes %0d of %0d flits after a cut", lane,
                     egress_depth(lane) - egress_todo[lane].size(), egress_depth(lane)));
    egress_ready_percent = 100;
    egress_settle();

    if (seen_poison_drop - poison_before != int'(reached > 0))
      fail($sformatf("lane %0d cut after %0d flits: poison_drop %0d, expected %0d", lane, reached,
                     seen_poison_drop - poison_before, int'(reached > 0)));
    if (egress_delivered - delivered_before != packets)
      fail($sformatf("lane %0d cut after %0d flits: %0d packets delivered, expected %0d", lane,
                     reached, egress_delivered - delivered_before, packets));
  endtask

  // Sequence
  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    node_cfg = '0;
    node_cfg.self = 12'h321;
    set_radix(5, 7, 3);
    epoch = 4'h3;
    epoch_change = 1'b0;
    mbox_flit = '0;
    control_drain_percent = 50;
    mbox_send_percent = 20;
    rx_pop_percent = 50;
    port_drain_percent = 60;
    gap_percent = 30;
    egress_send_percent = 70;
    egress_ready_percent = 70;
    random_bitmap(20);
    drive_idle();
    egress_rsp = '0;
    model_open = 1'b0;
    model_dropping = 1'b0;
    repeat (4) @(negedge clk);
    if (ingress_rsp.tready) fail("TREADY high in reset");
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    if (ingress_rsp.tready) fail("TREADY high before enable");
    if (eject_credit.credit != '0) fail("egress credit before enable");
    node_cfg.enable = 1'b1;

    // Both directions at once, random gaps, credits and backpressure
    fork
      ingress_random(600);
      begin
        for (int i = 0; i < 400; i++) egress_make_random($urandom_range(NumLanes - 1));
        egress_settle();
      end
    join
    ingress_settle();
    check_ingress_counts("random traffic");
    check_egress_final("random traffic");

    // Random traffic during an epoch change with random gaps, the mailbox busy
    mbox_send_percent = 60;
    control_drain_percent = 30;
    for (int i = 0; i < 6; i++) begin
      node_cfg.throttle_gap = 6'($urandom_range(i * 10));
      epoch_change = 1'b1;
      ingress_random(60);
      ingress_settle();
      epoch_change = 1'b0;
      ingress_random(20);
    end
    ingress_settle();
    check_ingress_counts("epoch change");
    if (throttled_first == 0) fail("no new packet followed another within 64 cycles in a change");
    throttle_directed();
    mbox_send_percent = 20;
    control_drain_percent = 50;

    // Enable cleared under ingress traffic
    enable_clear_case(30);

    // Slow drain and dense beats, so TREADY waits for credits
    port_drain_percent = 8;
    gap_percent = 0;
    epoch = 4'hA;
    node_cfg.self = 12'h1A2;
    ingress_random(200);
    ingress_settle();
    check_ingress_counts("credit starved");

    // Full radices, a new bitmap, and the directed cases
    port_drain_percent = 50;
    gap_percent = 20;
    set_radix(16, 16, 16);
    random_bitmap(5);
    epoch = 4'h5;
    ingress_directed();
    ingress_settle();
    ingress_boundaries();
    ingress_settle();
    check_ingress_counts("directed, full radices");
    set_radix(4, 1, 2);
    random_bitmap(30);
    ingress_directed();
    ingress_settle();
    ingress_boundaries();
    ingress_settle();
    set_radix(13, 2, 7);
    ingress_boundaries();
    ingress_settle();
    set_radix(4, 1, 2);
    ingress_random(200);
    ingress_settle();
    check_ingress_counts("directed, small radices");

    // Reset in mid-packet
    egress_settle();
    check_egress_final("before reset");
    egress_flush_poisoned();
    ingress_reset_case(1'b0);
    check_ingress_counts("reset in mid-packet");
    ingress_reset_case(1'b1);
    check_ingress_counts("reset in mid-packet, enable held");
    egress_settle();
    check_egress_final("after reset");

    // Round-robin among lanes with complete packets
    egress_round_robin();
    check_egress_final("round robin");

    // Packets cut on each lane, with none, one, some or all but the tail on egress
    for (int lane = LaneA; lane <= LaneE; lane++) begin
      egress_cut_case(lane, 0);
      egress_cut_case(lane, 1);
      egress_cut_case(lane, $urandom_range(MaxFlits - 2, 2));
      egress_cut_case(lane, MaxFlits - 1);
    end
    check_egress_final("cut packets");

    // Enable dropped and raised with packets buffered and in flight: credits restart from the
    // free slots and cut packets are dropped
    egress_send_percent = 90;
    egress_ready_percent = 20;
    for (int i = 0; i < 200; i++) egress_make_random($urandom_range(NumLanes - 1));
    for (int round = 0; round < 24; round++) begin
      repeat ($urandom_range(40, 5)) @(negedge clk);
      node_cfg.enable = 1'b0;
      repeat (coin() ? 2 : $urandom_range(6, 3)) @(negedge clk);
      node_cfg.enable = 1'b1;
    end
    egress_ready_percent = 60;
    egress_settle();
    check_egress_final("enable toggled");

    // Heavy backpressure with many short packets
    egress_ready_percent = 10;
    egress_send_percent = 100;
    for (int i = 0; i < 150; i++) egress_make(int'($urandom_range(NumLanes - 1)), 1, 1'b0, 1'b0);
    egress_settle();
    check_egress_final("short packets");

    $display("ingress: %0d beats accepted, %0d flits written, %0d normal, %0d overlong,",
             beats_accepted, flits_injected, count_normal, count_overlong);
    $display("  %0d outside, %0d dead, %0d headless, %0d cut; %0d bad_inject, %0d dead_dest",
             count_outside, count_dead, count_headless, count_cut, seen_bad_inject,
             seen_dead_dest);
    $display("egress: %0d packets delivered, %0d poisoned dropped", egress_delivered,
             seen_poison_drop);
    $display("  cut with flits on egress: %0d adaptive, %0d escape; cut before egress: %0d, %0d",
             egress_cut[LaneA], egress_cut[LaneE], egress_cut_empty[LaneA],
             egress_cut_empty[LaneE]);
    $display("mailbox: %0d flits sent, %0d received; %0d reinjected packets", mbox_delivered,
             rx_received, seen_reinject);
    if (mbox_delivered < 100) fail("fewer than 100 mailbox flits sent");
    if (rx_received < 50) fail("fewer than 50 control flits toward the mailbox");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #50_000_000;
    fail("time-out");
    $finish;
  end

endmodule
