// Memory master of the all-reduce engine
//
// Every request is one piece and becomes one AXI4 INCR burst with ID 0, so
// read data and write responses come back in request order and two in-order
// queues tell whose they are. Reads of the receiver, the transmitter and the
// copy job are arbitrated round robin, and a read waits while a write to the
// same piece is outstanding. Write data comes from the receiver, or from the
// read data of the copy job, and is sent only after its burst's address.
module kz_ar_mem
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter  kz_ar_cfg_t  Cfg            = KzArDefaultCfg,
  parameter  type         axi_req_t      = kz_ar_axi_req_t,
  parameter  type         axi_rsp_t      = kz_ar_axi_rsp_t,
  localparam int unsigned NumReadClients = 2
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  kz_ar_rd_req_t  [NumReadClients-1:0] rd_req_i,
  input  logic           [NumReadClients-1:0] rd_req_valid_i,
  output logic           [NumReadClients-1:0] rd_req_ready_o,
  output kz_ar_rd_data_t                      rd_data_o,
  output logic           [NumReadClients-1:0] rd_data_valid_o,
  input  logic           [NumReadClients-1:0] rd_data_ready_i,
  input  kz_ar_wr_req_t                       wr_req_i,
  input  logic                                wr_req_valid_i,
  output logic                                wr_req_ready_o,
  input  kz_ar_wr_data_t                      wr_data_i,
  input  logic                                wr_data_valid_i,
  output logic                                wr_data_ready_o,
  output logic                                wr_done_o,
  output logic                                wr_done_error_o,
  input  kz_ar_copy_t                         copy_i,
  input  logic                                copy_start_i,
  output logic                                copy_done_o,
  input  logic                                stop_i,
  output logic                                idle_o,
  output kz_ar_error_t                        error_o,
  output logic                                ev_mem_error_o,
  output axi_req_t                            axi_req_o,
  input  axi_rsp_t                            axi_rsp_i
);

  // Requesters of the read arbiter, the copy job after the two clients
  localparam int unsigned NumRequesters = NumReadClients + 1;
  localparam int unsigned CopyRequester = NumReadClients;
  localparam int unsigned RequesterWidth = $clog2(NumRequesters);

  localparam int unsigned MaxReads = Cfg.MaxReads;
  localparam int unsigned MaxWrites = Cfg.MaxWrites;
  localparam int unsigned WriteSlotWidth = (MaxWrites > 1) ? $clog2(MaxWrites) : 1;
  localparam int unsigned ReadCountWidth = $clog2(MaxReads + 1);
  localparam int unsigned WriteCountWidth = $clog2(MaxWrites + 1);
  localparam int unsigned OwedWidth = $clog2(MaxReads + MaxWrites + 1);
  localparam int unsigned BeatWidth = $clog2(BeatsPerPiece);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned PieceAddrWidth = AxiAddrWidth - PieceShift;
  localparam int unsigned AddrTop = AxiAddrWidth - 1;
  localparam int unsigned StepLow = PieceShift + 16;
  localparam int unsigned SkidDepth = 2;

  localparam logic [2:0] AxiSize = 3'(BeatShift);
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheBufferable = 4'b0011;

  typedef logic [RequesterWidth-1:0] requester_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [WriteSlotWidth-1:0] write_slot_t;
  typedef logic [ReadCountWidth-1:0] read_count_t;
  typedef logic [WriteCountWidth-1:0] write_count_t;
  typedef logic [OwedWidth-1:0] owed_t;
  typedef logic [PieceAddrWidth-1:0] piece_addr_t;
  typedef logic [AxiStrbWidth-1:0] strb_t;

  // Issued read, in the order of its data
  typedef struct packed {
    requester_t requester;
    mem_tag_t   tag;
    beat_t      last_beat;
  } read_entry_t;

  // Accepted write, in the order of its data
  typedef struct packed {
    piece_len_t len;
    logic       copy;
  } write_entry_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } read_beat_t;

  function automatic beat_t last_beat_of(input piece_len_t len);
    piece_len_t bytes_before_last;
    bytes_before_last = len - 1'b1;
    return beat_t'(bytes_before_last >> BeatShift);
  endfunction

  // Strobes of a piece's last beat, every byte when the piece fills it
  function automatic strb_t last_strobe(input logic [BeatShift-1:0] used);
    return (used == '0) ? '1 : ~(strb_t'('1) << used);
  endfunction

  // Next piece address of the copy job. The upper bits step on a carry kept
  // from the step before, so no carry runs through all 41 bits in one cycle.
  function automatic addr_t next_piece(input addr_t addr, input logic carry);
    addr_t next;
    next = addr;
    next[StepLow-1:PieceShift] = addr[StepLow-1:PieceShift] + 1'b1;
    next[AddrTop:StepLow] = addr[AddrTop:StepLow] + (AxiAddrWidth - StepLow)'(carry);
    return next;
  endfunction

  typedef logic [StepLow-PieceShift-1:0] step_low_t;

  function automatic kz_ar_axi_ax_t burst(input addr_t addr, input piece_len_t len);
    kz_ar_axi_ax_t ax;
    ax       = '0;
    ax.addr  = addr;
    ax.len   = 8'(last_beat_of(len));
    ax.size  = AxiSize;
    ax.burst = AxiBurstIncr;
    ax.cache = AxiCacheBufferable;
    return ax;
  endfunction

  // Held read requests
  kz_ar_rd_req_t [NumReadClients-1:0] held_q;
  logic [NumReadClients-1:0] held_valid_q;
  logic [NumReadClients-1:0] held_blocked;
  logic [NumReadClients-1:0] rd_req_take;

  // Copy job
  logic copy_active_q;
  addr_t copy_src_q;
  addr_t copy_dst_q;
  logic copy_src_carry_q;
  logic copy_dst_carry_q;
  piece_t copy_left_q;
  piece_len_t copy_last_len_q;
  piece_len_t copy_len;
  write_count_t copy_pending_q;
  logic copy_request;
  logic copy_write_done;

  // Read arbitration and issue
  logic [NumRequesters-1:0] arb_request;
  logic [NumRequesters-1:0] arb_grant;
  requester_t arb_index;
  logic arb_valid;
  logic read_room;
  logic read_issue;
  addr_t issue_addr;
  piece_len_t issue_len;
  mem_tag_t issue_tag;
  logic ar_valid_q;
  kz_ar_axi_ax_t ar_q;

  // Read data
  read_entry_t order_head;
  logic order_empty;
  logic order_full;
  logic [$clog2(MaxReads + 1)-1:0] order_count;
  logic order_pop;
  logic r_ready;
  read_beat_t r_in;
  read_beat_t r_head;
  logic r_empty;
  logic r_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SkidDepth + 1)-1:0] r_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic r_pop;
  beat_t r_beat_q;
  logic r_last;
  logic r_error_q;
  read_count_t discard_q;
  logic r_discard;
  logic r_copy_beat;
  logic read_error_event;

  // Write requests
  logic write_room;
  logic write_accept;
  logic write_push;
  addr_t write_addr;
  piece_len_t write_len;
  logic aw_valid_q;
  kz_ar_axi_ax_t aw_q;

  // Outstanding writes by slot, freed in order by the responses
  piece_addr_t [MaxWrites-1:0] table_addr_q;
  logic [MaxWrites-1:0] table_valid_q;
  logic [MaxWrites-1:0] table_copy_q;
  write_slot_t table_head_q;
  write_slot_t table_tail_q;
  write_count_t table_count_q;
  logic b_ready;
  logic b_take;
  logic b_error;
  write_count_t quiet_q;
  logic write_error_event;

  // Write data
  write_entry_t write_head;
  logic write_fifo_empty;
  // Never full: an entry lives no longer than its row in the write table
  /* verilator lint_off UNUSEDSIGNAL */
  logic write_fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(MaxWrites + 1)-1:0] write_fifo_count;
  logic write_fifo_pop;
  write_count_t aw_ahead_q;
  write_count_t fill_q;
  beat_t w_beat_q;
  logic w_last;
  logic w_fill;
  logic w_go;
  logic w_push;
  kz_ar_axi_w_t w_in;
  kz_ar_axi_w_t w_head;
  logic w_empty;
  logic w_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SkidDepth + 1)-1:0] w_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aw_take;

  // Reports
  owed_t owed_q;
  owed_t owed_sum;
  logic wr_done_q;
  logic wr_done_error_q;
  logic copy_done_q;
  logic error_q;

  function automatic write_slot_t next_slot(input write_slot_t slot);
    return (slot == write_slot_t'(MaxWrites - 1)) ? '0 : slot + 1'b1;
  endfunction

  // No response is taken while in reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Write-before-read: a held read waits while any outstanding write covers its
  // piece. The table has one flop row per write, so every row is compared at once.
  always_comb begin
    for (int c = 0; c < NumReadClients; c++) begin
      held_blocked[c] = 1'b0;
      for (int slot = 0; slot < MaxWrites; slot++) begin
        if (table_valid_q[slot] && table_addr_q[slot] == held_q[c].addr[AddrTop:PieceShift]) begin
          held_blocked[c] = 1'b1;
        end
      end
    end
  end

  // Read arbitration

  assign copy_len = (copy_left_q == piece_t'(1)) ? copy_last_len_q : piece_len_t'(PieceBytes);
  assign read_room = !stop_i && !order_full && (!ar_valid_q || axi_rsp_i.ar_ready);
  assign write_room = !stop_i && table_count_q != write_count_t'(MaxWrites) &&
      (!aw_valid_q || axi_rsp_i.aw_ready);
  assign copy_request = copy_active_q && copy_left_q != '0 && write_room;
  assign arb_request = {NumRequesters{read_room}} & {copy_request, held_valid_q & ~held_blocked};

  kz_rr_arbiter #(
    .NumReq(NumRequesters)
  ) u_arbiter (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (arb_request),
    .update_i (1'b1),
    .gnt_o    (arb_grant),
    .gnt_idx_o(arb_index),
    .valid_o  (arb_valid)
  );

  assign read_issue = arb_valid;

  always_comb begin
    issue_addr = copy_src_q;
    issue_len  = copy_len;
    issue_tag  = '0;
    for (int c = 0; c < NumReadClients; c++) begin
      if (arb_grant[c]) begin
        issue_addr = held_q[c].addr;
        issue_len  = held_q[c].len;
        issue_tag  = held_q[c].tag;
      end
    end
  end

  // Held requests, one per client
  for (genvar c = 0; c < NumReadClients; c++) begin : g_held
    assign rd_req_ready_o[c] = !stop_i && (!held_valid_q[c] || arb_grant[c]);
    assign rd_req_take[c] = rd_req_valid_i[c] && rd_req_ready_o[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_valid_q[c] <= 1'b0;
      end else if (stop_i) begin
        held_valid_q[c] <= 1'b0;
      end else if (rd_req_take[c]) begin
        held_valid_q[c] <= 1'b1;
      end else if (arb_grant[c]) begin
        held_valid_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_req_take[c]) begin
        held_q[c] <= rd_req_i[c];
      end
    end
  end

  // Read address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (read_issue) begin
      ar_valid_q <= 1'b1;
    end else if (axi_rsp_i.ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      ar_q <= burst(issue_addr, issue_len);
    end
  end

  // Read order, one entry per issued burst until its last beat leaves
  kz_fifo #(
    .Depth (MaxReads),
    .data_t(read_entry_t)
  ) u_read_order (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (read_issue),
    .wdata_i('{requester: arb_index, tag: issue_tag, last_beat: last_beat_of(issue_len)}),
    .pop_i  (order_pop),
    .rdata_o(order_head),
    .empty_o(order_empty),
    .full_o (order_full),
    .count_o(order_count)
  );

  // Read data skid buffer
  assign r_ready = live_q && !r_full;
  assign r_in = '{data: axi_rsp_i.r.data, resp: axi_rsp_i.r.resp, last: axi_rsp_i.r.last};

  kz_fifo #(
    .Depth (SkidDepth),
    .data_t(read_beat_t)
  ) u_read_skid (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (axi_rsp_i.r_valid && r_ready),
    .wdata_i(r_in),
    .pop_i  (r_pop),
    .rdata_o(r_head),
    .empty_o(r_empty),
    .full_o (r_full),
    .count_o(r_count)
  );

  // Read data to its requester. Data of reads that were outstanding at a stop
  // is drained here, so that the bus never waits on a client that has let go.
  assign r_last = r_beat_q == order_head.last_beat;
  assign r_discard = discard_q != '0;
  assign r_copy_beat = !r_empty && !r_discard &&
      order_head.requester == requester_t'(CopyRequester);

  always_comb begin
    rd_data_o.data  = r_head.data;
    rd_data_o.tag   = order_head.tag;
    rd_data_o.last  = r_last;
    rd_data_o.error = r_head.resp[1];
  end

  for (genvar c = 0; c < NumReadClients; c++) begin : g_read_data
    assign rd_data_valid_o[c] = !r_empty && !r_discard && order_head.requester == requester_t'(c);
  end

  assign r_pop = (!r_empty && r_discard) || |(rd_data_valid_o & rd_data_ready_i) ||
      (r_copy_beat && w_push);
  assign order_pop = r_pop && r_last;
  assign read_error_event = order_pop && (r_error_q || r_head.resp[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_beat_q  <= '0;
      r_error_q <= 1'b0;
      discard_q <= '0;
    end else begin
      if (order_pop) begin
        r_beat_q  <= '0;
        r_error_q <= 1'b0;
      end else if (r_pop) begin
        r_beat_q  <= r_beat_q + 1'b1;
        r_error_q <= r_error_q || r_head.resp[1];
      end
      if (stop_i) begin
        discard_q <= read_count_t'(order_count) - read_count_t'(order_pop);
      end else if (order_pop && r_discard) begin
        discard_q <= discard_q - 1'b1;
      end
    end
  end

  // Write requests. The write client waits while the copy job runs, whose
  // writes go in beside its reads.

  assign wr_req_ready_o = write_room && !copy_active_q;
  assign write_accept = wr_req_valid_i && wr_req_ready_o;
  assign write_push = write_accept || arb_grant[CopyRequester];
  assign write_addr = copy_active_q ? copy_dst_q : wr_req_i.addr;
  assign write_len = copy_active_q ? copy_len : wr_req_i.len;
  assign aw_take = aw_valid_q && axi_rsp_i.aw_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (write_push) begin
      aw_valid_q <= 1'b1;
    end else if (axi_rsp_i.aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_push) begin
      aw_q <= burst(write_addr, write_len);
    end
  end

  // Write table
  assign b_ready = live_q;
  assign b_take = axi_rsp_i.b_valid && b_ready;
  assign b_error = axi_rsp_i.b.resp[1];
  assign write_error_event = b_take && b_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q <= '0;
      table_head_q  <= '0;
      table_tail_q  <= '0;
      table_count_q <= '0;
      quiet_q       <= '0;
    end else begin
      if (write_push) begin
        table_valid_q[table_tail_q] <= 1'b1;
        table_tail_q <= next_slot(table_tail_q);
      end
      if (b_take) begin
        table_valid_q[table_head_q] <= 1'b0;
        table_head_q <= next_slot(table_head_q);
      end
      if (write_push && !b_take) begin
        table_count_q <= table_count_q + 1'b1;
      end else if (b_take && !write_push) begin
        table_count_q <= table_count_q - 1'b1;
      end
      if (stop_i) begin
        quiet_q <= table_count_q - write_count_t'(b_take);
      end else if (b_take && quiet_q != '0) begin
        quiet_q <= quiet_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_push) begin
      table_addr_q[table_tail_q] <= write_addr[AddrTop:PieceShift];
      table_copy_q[table_tail_q] <= copy_active_q;
    end
  end

  // Write data. A burst's beats follow its address, and the master sends the
  // rest of a burst itself, with zero strobes, when a stop finds it
  // unfinished.

  kz_fifo #(
    .Depth (MaxWrites),
    .data_t(write_entry_t)
  ) u_write_order (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (write_push),
    .wdata_i('{len: write_len, copy: copy_active_q}),
    .pop_i  (write_fifo_pop),
    .rdata_o(write_head),
    .empty_o(write_fifo_empty),
    .full_o (write_fifo_full),
    .count_o(write_fifo_count)
  );

  assign w_fill = fill_q != '0;
  assign w_last = w_beat_q == last_beat_of(write_head.len);
  assign w_go = !write_fifo_empty && aw_ahead_q != '0 && !w_full;
  assign wr_data_ready_o = w_go && !w_fill && !write_head.copy;

  always_comb begin
    w_push = 1'b0;
    w_in.data = wr_data_i.data;
    if (w_go) begin
      if (w_fill) begin
        w_push = 1'b1;
      end else if (write_head.copy) begin
        w_push = r_copy_beat;
      end else begin
        w_push = wr_data_valid_i;
      end
    end
    if (write_head.copy) begin
      w_in.data = r_head.data;
    end
    if (w_fill) begin
      w_in.data = '0;
      w_in.strb = '0;
    end else begin
      w_in.strb = w_last ? last_strobe(write_head.len[BeatShift-1:0]) : '1;
    end
    w_in.last = w_last;
  end

  assign write_fifo_pop = w_push && w_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q   <= '0;
      aw_ahead_q <= '0;
      fill_q     <= '0;
    end else begin
      if (write_fifo_pop) begin
        w_beat_q <= '0;
      end else if (w_push) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
      if (aw_take && !write_fifo_pop) begin
        aw_ahead_q <= aw_ahead_q + 1'b1;
      end else if (write_fifo_pop && !aw_take) begin
        aw_ahead_q <= aw_ahead_q - 1'b1;
      end
      if (stop_i) begin
        fill_q <= write_count_t'(write_fifo_count) - write_count_t'(write_fifo_pop);
      end else if (write_fifo_pop && w_fill) begin
        fill_q <= fill_q - 1'b1;
      end
    end
  end

  kz_fifo #(
    .Depth (SkidDepth),
    .data_t(kz_ar_axi_w_t)
  ) u_write_skid (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (w_push),
    .wdata_i(w_in),
    .pop_i  (!w_empty && axi_rsp_i.w_ready),
    .rdata_o(w_head),
    .empty_o(w_empty),
    .full_o (w_full),
    .count_o(w_count)
  );

  // Copy job
  assign copy_write_done = b_take && table_copy_q[table_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_active_q    <= 1'b0;
      copy_src_q       <= '0;
      copy_dst_q       <= '0;
      copy_src_carry_q <= 1'b0;
      copy_dst_carry_q <= 1'b0;
      copy_left_q      <= '0;
      copy_last_len_q  <= '0;
      copy_pending_q   <= '0;
      copy_done_q      <= 1'b0;
    end else begin
      copy_done_q <= 1'b0;
      if (arb_grant[CopyRequester] && !copy_write_done) begin
        copy_pending_q <= copy_pending_q + 1'b1;
      end else if (copy_write_done && !arb_grant[CopyRequester]) begin
        copy_pending_q <= copy_pending_q - 1'b1;
      end
      if (stop_i) begin
        copy_active_q <= 1'b0;
        copy_left_q   <= '0;
      end else if (copy_start_i) begin
        copy_active_q    <= 1'b1;
        copy_src_q       <= copy_i.src;
        copy_dst_q       <= copy_i.dst;
        copy_src_carry_q <= copy_i.src[StepLow-1:PieceShift] == '1;
        copy_dst_carry_q <= copy_i.dst[StepLow-1:PieceShift] == '1;
        copy_left_q      <= copy_i.num_pieces;
        copy_last_len_q  <= copy_i.last_len;
      end else if (copy_active_q) begin
        if (arb_grant[CopyRequester]) begin
          copy_src_q       <= next_piece(copy_src_q, copy_src_carry_q);
          copy_dst_q       <= next_piece(copy_dst_q, copy_dst_carry_q);
          copy_src_carry_q <= copy_src_q[StepLow-1:PieceShift] == ~step_low_t'(1);
          copy_dst_carry_q <= copy_dst_q[StepLow-1:PieceShift] == ~step_low_t'(1);
          copy_left_q      <= copy_left_q - 1'b1;
        end else if (copy_left_q == '0 && copy_pending_q == '0) begin
          copy_active_q <= 1'b0;
          copy_done_q   <= 1'b1;
        end
      end
    end
  end

  // Reports. A read and a write error in one cycle leave one event owed, so
  // the counter sees every erroneous transaction.
  assign owed_sum = owed_q + owed_t'(read_error_event) + owed_t'(write_error_event);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q          <= '0;
      error_q         <= 1'b0;
      wr_done_q       <= 1'b0;
      wr_done_error_q <= 1'b0;
    end else begin
      error_q         <= owed_sum != '0;
      owed_q          <= (owed_sum != '0) ? owed_sum - 1'b1 : '0;
      wr_done_q       <= b_take && !table_copy_q[table_head_q] && quiet_q == '0 && !stop_i;
      wr_done_error_q <= b_error;
    end
  end

  assign wr_done_o = wr_done_q;
  assign wr_done_error_o = wr_done_q && wr_done_error_q;
  assign copy_done_o = copy_done_q;
  assign ev_mem_error_o = error_q;

  always_comb begin
    error_o       = '0;
    error_o.valid = error_q;
    error_o.cause = CauseMemory;
  end

  assign idle_o = held_valid_q == '0 && !copy_active_q && !ar_valid_q && order_empty &&
      r_empty && !aw_valid_q && table_count_q == '0 && write_fifo_empty && w_empty;

  // Bus
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.ar       = ar_q;
    axi_req_o.r_ready  = r_ready;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.aw       = aw_q;
    axi_req_o.w_valid  = !w_empty;
    axi_req_o.w        = w_head;
    axi_req_o.b_ready  = b_ready;
  end

  // Assertions
`ifndef SYNTHESIS
  read_count_t axi_reads_q;
  write_count_t axi_writes_q;
  logic ar_take;
  logic r_take;

  assign ar_take = ar_valid_q && axi_rsp_i.ar_ready;
  assign r_take  = axi_rsp_i.r_valid && r_ready;

  // Independent counts of the bursts on the bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_reads_q  <= '0;
      axi_writes_q <= '0;
    end else begin
      axi_reads_q  <= axi_reads_q + read_count_t'(ar_take) -
          read_count_t'(r_take && axi_rsp_i.r.last);
      axi_writes_q <= axi_writes_q + write_count_t'(aw_take) - write_count_t'(b_take);
    end
  end

  a_read_limit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_reads_q <= read_count_t'(MaxReads));
  a_write_limit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_writes_q <= write_count_t'(MaxWrites));
  a_no_stray_r : assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.r_valid |-> axi_reads_q != '0);
  a_no_stray_b : assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.b_valid |-> axi_writes_q != '0);

  // Handshakes held until taken
  a_ar_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_q && !axi_rsp_i.ar_ready |=> ar_valid_q && $stable(ar_q));
  a_aw_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_q && !axi_rsp_i.aw_ready |=> aw_valid_q && $stable(aw_q));
  a_w_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !w_empty && !axi_rsp_i.w_ready |=> !w_empty && $stable(w_head));
  a_r_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.r_valid && !axi_req_o.r_ready |=> axi_rsp_i.r_valid && $stable(axi_rsp_i.r));
  for (genvar c = 0; c < NumReadClients; c++) begin : g_client_assertions
    a_rd_req_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_i[c] && !rd_req_ready_o[c] && !stop_i |=> rd_req_valid_i[c]);
    a_rd_data_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_data_valid_o[c] && !rd_data_ready_i[c] && !stop_i |=> rd_data_valid_o[c]);
    a_rd_req_piece : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_i[c] |-> rd_req_i[c].addr[PieceShift-1:0] == '0 &&
      rd_req_i[c].len != '0 && rd_req_i[c].len <= piece_len_t'(PieceBytes));
  end
  a_wr_req_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_i && !wr_req_ready_o && !stop_i |=> wr_req_valid_i);
  a_wr_data_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_data_valid_i && !wr_data_ready_o && !stop_i |=> wr_data_valid_i);
  a_wr_req_piece : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_i |-> wr_req_i.addr[PieceShift-1:0] == '0 &&
    wr_req_i.len != '0 && wr_req_i.len <= piece_len_t'(PieceBytes));
  a_wr_data_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_data_valid_i && wr_data_ready_o |-> wr_data_i.last == w_last);

  // Bursts of one piece with ID 0 that stay inside a 4 KiB page
  a_ar_burst : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_q |-> ar_q.id == '0 && ar_q.size == AxiSize && ar_q.burst == AxiBurstIncr &&
    ar_q.len < 8'(BeatsPerPiece));
  a_aw_burst : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_q |-> aw_q.id == '0 && aw_q.size == AxiSize && aw_q.burst == AxiBurstIncr &&
    aw_q.len < 8'(BeatsPerPiece));
  a_ar_4k : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_q |-> 13'(ar_q.addr[11:0]) + ((13'(ar_q.len) + 1'b1) << BeatShift) <= 13'h1000);
  a_aw_4k : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_q |-> 13'(aw_q.addr[11:0]) + ((13'(aw_q.len) + 1'b1) << BeatShift) <= 13'h1000);

  // Strobes: every byte before the last beat, the piece's bytes from byte 0 in
  // the last one, and nothing in a beat that ends a burst after a stop
  a_strobe_full : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !w_empty && !w_head.last |-> w_head.strb == '1 || w_head.strb == '0);
  a_strobe_low : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !w_empty && w_head.last |-> (w_head.strb & (w_head.strb + 1'b1)) == '0);
  a_r_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_pop |-> r_head.last == r_last);

  // Write-before-read: no outstanding write covers a read at its issue
  function automatic logic write_outstanding(input piece_addr_t addr);
    for (int slot = 0; slot < MaxWrites; slot++) begin
      if (table_valid_q[slot] && table_addr_q[slot] == addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  a_read_after_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_issue && !arb_grant[CopyRequester] |-> !write_outstanding(issue_addr[AddrTop:PieceShift]));

  // The copy job starts with no client write still waiting for its data, since
  // the copy's write data comes from its reads and would queue behind it
  a_copy_start_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
    copy_start_i |-> !copy_active_q && write_fifo_empty);
  a_table_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    table_count_q == write_count_t'($countones(table_valid_q)));
  a_error_resp_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.b_valid |-> !$isunknown(axi_rsp_i.b.resp));

  // Nothing requested or accepted in reset
  a_quiet_in_reset : assert property (@(posedge clk_i)
    !rst_ni |-> !axi_req_o.ar_valid && !axi_req_o.aw_valid && !axi_req_o.w_valid &&
    !axi_req_o.r_ready && !axi_req_o.b_ready);
`endif

endmodule
