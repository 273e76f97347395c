// Router network port at one end: sends within credits, receives into buffers of the router's depths

class kz_link_tb_router;
  virtual kz_link_tb_end_if vif;
  int side;
  kz_link_tb_scoreboard scoreboard;

  // Traffic settings
  int unsigned load = 50;
  bit [NumLanes-1:0] lanes = '1;
  int unsigned delay_min = 0;
  int unsigned delay_max = 6;
  bit traffic = 0;
  bit saturate = 0;
  bit ready = 1;
  int unsigned singles = 0;

  // Link state as the port sees it
  bit up_q = 0;
  int unsigned up_run = 0;
  bit advertised = 0;
  int unsigned rises = 0;
  int unsigned falls = 0;
  int unsigned rise_cycle = 0;
  int unsigned fall_cycle = 0;

  // Credits toward the far router, and packets open on each lane
  int credits[NumLanes];
  int packet_left[NumLanes];

  // Receive buffers and the credits they still owe
  kz_flit_t buffer[NumLanes][$];
  int unsigned hold[NumLanes];
  int pending[NumLanes];

  // Counts
  int unsigned sent = 0;
  int unsigned taken = 0;
  int unsigned delivered = 0;
  int unsigned taken_at_rise = 0;
  int unsigned delivered_at_rise = 0;
  int unsigned serial = 0;
  bit driven_q = 0;
  int unsigned last_tag = 0;
  int unsigned last_delivery = 0;

  // Delivery cycles, kept while a test records them
  bit record = 0;
  int unsigned deliveries[$];

  function new(virtual kz_link_tb_end_if vif, int side, kz_link_tb_scoreboard scoreboard);
    this.vif = vif;
    this.side = side;
    this.scoreboard = scoreboard;
    for (int lane = 0; lane < NumLanes; lane++) begin
      credits[lane] = 0;
      packet_left[lane] = 0;
      hold[lane] = 0;
      pending[lane] = 0;
    end
  endfunction

  function bit rx_live();
    return up_run >= RxLiveRun;
  endfunction

  function bit tx_live();
    return up_run >= TxLiveRun;
  endfunction

  function int unsigned occupancy(int lane);
    return buffer[lane].size();
  endfunction

  function bit idle();
    for (int lane = 0; lane < NumLanes; lane++)
      if (packet_left[lane] != 0 || buffer[lane].size() != 0 || pending[lane] != 0) return 0;
    return singles == 0;
  endfunction

  function int unsigned next_tag();
    int unsigned next = serial + 1;
    return {side[0], next[30:0]};
  endfunction

  function int unsigned draw_delay();
    if (saturate) return 0;
    return $urandom_range(delay_min, delay_max);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk_i);
      step(now());
    end
  endtask

  // One cycle: sample what the link showed in this cycle, drive what the router shows in the next
  function void step(int unsigned cycle);
    bit up;
    kz_flit_t flit_in;
    kz_credit_t credit_in;
    kz_flit_t flit_out;
    kz_credit_t credit_out;

    // In reset the top checks the pins, and the port sees the link down
    up = vif.link_up === 1'b1 && vif.rst_n === 1'b1;
    flit_in = vif.rst_n === 1'b1 ? vif.router_flit_o : '0;
    credit_in = vif.rst_n === 1'b1 ? vif.router_credit_o : '0;
    flit_out = '0;
    credit_out = '0;

    // The link takes a flit only while its link_up is high
    if (driven_q && up) taken++;

    // Link state
    if (up && !up_q) begin
      rises++;
      rise_cycle = cycle;
      taken_at_rise = taken;
      delivered_at_rise = delivered;
      for (int lane = 0; lane < NumLanes; lane++) credits[lane] = 0;
      scoreboard.on_rise(side, cycle);
    end
    if (!up && up_q) begin
      falls++;
      fall_cycle = cycle;
      advertised = 0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        credits[lane] = 0;
        pending[lane] = 0;
        packet_left[lane] = 0;
      end
      scoreboard.on_drop(side, cycle);
    end
    up_q = up;
    up_run = up ? (up_run < 1000000 ? up_run + 1 : up_run) : 0;

    // Flit from the link. The port still takes one in the cycle in which link_up falls.
    if (flit_in.valid === 1'b1) begin
      int lane;
      lane = int'(flit_in.lane);
      if (!up && fall_cycle != cycle)
        tb_error($sformatf("router %s: flit delivered while link_up is low", end_name(side)));
      else if (up && !rx_live())
        tb_error($sformatf("router %s: flit delivered %0d cycles after link_up rose, before the port listens",
                           end_name(side), up_run - 1));
      delivered++;
      last_delivery = cycle;
      if (record) deliveries.push_back(cycle);
      scoreboard.on_deliver(side, flit_in, cycle);
      if (lane >= NumLanes) begin
        tb_error($sformatf("router %s: flit with lane code %0d", end_name(side), lane));
      end else if (buffer[lane].size() >= LaneDepth[lane]) begin
        tb_error($sformatf("router %s: flit on full lane %0d", end_name(side), lane));
      end else begin
        if (buffer[lane].size() == 0) hold[lane] = draw_delay();
        buffer[lane].push_back(flit_in);
      end
    end else if ($isunknown(flit_in.valid)) begin
      tb_error($sformatf("router %s: flit valid unknown", end_name(side)));
    end

    // Credits from the link
    for (int lane = 0; lane < NumLanes; lane++)
      if (credit_in.credit[lane] !== 1'b0 && !(!up && fall_cycle == cycle)) begin
        if (!up) tb_error($sformatf("router %s: credit on lane %0d while link_up is low", end_name(side), lane));
        else if (!rx_live())
          tb_error($sformatf("router %s: credit on lane %0d %0d cycles after link_up rose, before the port listens",
                             end_name(side), lane, up_run - 1));
        else begin
          credits[lane]++;
          if (credits[lane] > LaneDepth[lane])
            tb_error($sformatf("router %s: %0d credits on lane %0d of depth %0d", end_name(side),
                               credits[lane], lane, LaneDepth[lane]));
        end
      end

    // Free slots are advertised once the port sends, then one credit per freed slot
    if (tx_live() && !advertised) begin
      advertised = 1;
      for (int lane = 0; lane < NumLanes; lane++) pending[lane] = LaneDepth[lane] - buffer[lane].size();
    end
    for (int lane = 0; lane < NumLanes; lane++)
      if (buffer[lane].size() > 0) begin
        if (hold[lane] == 0) begin
          void'(buffer[lane].pop_front());
          if (advertised) pending[lane]++;
          if (buffer[lane].size() > 0) hold[lane] = draw_delay();
        end else begin
          hold[lane]--;
        end
      end
    if (tx_live())
      for (int lane = 0; lane < NumLanes; lane++)
        if (pending[lane] > 0) begin
          credit_out.credit[lane] = 1'b1;
          pending[lane]--;
        end

    // Flit to the link
    if (tx_live()) flit_out = next_flit(cycle);
    driven_q = flit_out.valid;

    vif.router_flit_i <= flit_out;
    vif.router_credit_i <= credit_out;
    vif.router_ready_i <= ready;
  endfunction

  // A single-flit packet asked for by a test goes first, then the random stream
  function kz_flit_t next_flit(int unsigned cycle);
    kz_flit_t flit;
    int choice[$];
    int lane;
    bit offer;
    flit = '0;
    if (singles > 0 && credits[LaneAdaptive] > 0 && packet_left[LaneAdaptive] == 0) begin
      singles--;
      return make_flit(LaneAdaptive, 1, cycle);
    end
    offer = saturate || $urandom_range(0, 99) < load;
    if (!offer) return flit;
    for (int i = 0; i < NumLanes; i++)
      if (lanes[i] && credits[i] > 0 && (packet_left[i] > 0 || traffic)) choice.push_back(i);
    if (choice.size() == 0) return flit;
    lane = choice[$urandom_range(0, choice.size() - 1)];
    if (packet_left[lane] == 0)
      return make_flit(lane, lane == LaneControl ? 1 : $urandom_range(1, MaxPacketFlits), cycle);
    return make_flit(lane, 0, cycle);
  endfunction

  // Length 0 continues the open packet. The low data bits carry a tag unique to this end.
  function kz_flit_t make_flit(int lane, int unsigned length, int unsigned cycle);
    kz_flit_t flit;
    flit = '0;
    flit.valid = 1'b1;
    flit.lane = lane_e'(lane);
    if (length > 0) begin
      flit.head = 1'b1;
      packet_left[lane] = length;
    end
    packet_left[lane]--;
    flit.tail = packet_left[lane] == 0;
    flit.poison = $urandom_range(0, 31) == 0;
    for (int word = 1; word < DataWidth / 32; word++) flit.data[32*word+:32] = $urandom;
    serial++;
    last_tag = {side[0], serial[30:0]};
    flit.data[31:0] = last_tag;
    credits[lane]--;
    sent++;
    scoreboard.on_send(side, flit, cycle + 1);
    return flit;
  endfunction
endclass
