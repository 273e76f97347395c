// Packet output: packet queues, read buffer and the flit stream to the port
//
// Issued packets wait in a resend queue and a new-packet queue, each with its
// read-buffer or forward-queue slot. At every packet boundary a control packet
// goes first, then a resend whose data is in, then the next new packet once the
// window lets it out. Flits are made one cycle ahead of a small output FIFO, so
// body reads are hidden and packets follow each other without a gap. Packets of
// a dropped stream, or acknowledged while they waited, are thrown away and
// their slots freed, and a clear (stop of the collective) empties everything
// but the packet on its way out.
module kz_ar_tx_out
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter  kz_ar_cfg_t  Cfg           = KzArDefaultCfg,
  parameter  type         rd_data_t     = kz_ar_rd_data_t,
  parameter  type         flit_t        = kz_ar_flit_t,
  parameter  type         ctrl_t        = kz_ar_ctrl_t,
  localparam int unsigned ReadSlotWidth = $clog2(Cfg.TxReadSlots),
  localparam int unsigned FwdSlotWidth  = $clog2(Cfg.FwdSlots),
  localparam int unsigned SlotWidth     =
      (ReadSlotWidth > FwdSlotWidth) ? ReadSlotWidth : FwdSlotWidth
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     flush_i,
  input  logic                     clear_i,
  input  coll_t                    coll_i,
  input  phase_e                   phase_i,
  input  node_t                    succ_i,
  input  seq_t                     acked_i,
  input  logic                     send_open_i,
  input  logic                     failed_i,
  input  logic                     push_retx_i,
  output logic                     push_retx_ready_o,
  input  logic                     push_new_i,
  output logic                     push_new_ready_o,
  output logic                     push_new_spare_o,
  input  seq_t                     push_seq_i,
  input  step_t                    push_step_i,
  input  piece_t                   push_piece_i,
  input  piece_len_t               push_len_i,
  input  logic                     push_from_src_i,
  input  logic                     push_last_i,
  input  logic                     push_fwd_i,
  input  logic [    SlotWidth-1:0] push_slot_i,
  output logic                     read_room_retx_o,
  output logic                     read_spare_o,
  output logic [ReadSlotWidth-1:0] read_slot_o,
  input  logic                     read_alloc_i,
  input  rd_data_t                 rd_data_i,
  input  logic                     rd_data_valid_i,
  output logic                     fwd_read_o,
  output logic [ FwdSlotWidth-1:0] fwd_read_slot_o,
  output logic [ FlitIdxWidth-1:0] fwd_read_flit_o,
  input  logic [    DataWidth-1:0] fwd_rdata_i,
  output logic                     fwd_free_o,
  output logic [ FwdSlotWidth-1:0] fwd_free_slot_o,
  output logic                     fwd_hold_o,
  input  ctrl_t                    ctrl_i,
  input  logic                     ctrl_valid_i,
  output logic                     ctrl_pop_o,
  output flit_t                    eng_tx_o,
  output logic                     eng_tx_valid_o,
  input  logic                     eng_tx_ready_i,
  output logic                     sent_new_o,
  output seq_t                     sent_seq_o,
  output piece_t                   sent_piece_o,
  output step_t                    sent_step_o,
  output logic                     sent_from_src_o,
  output logic                     sent_last_o,
  output kz_ar_events_t            events_o
);

  localparam int unsigned QueueDepth = Cfg.Window;
  localparam int unsigned NearWidth = $clog2(Cfg.Window) + 3;
  localparam int unsigned ReadSlots = Cfg.TxReadSlots;
  localparam int unsigned ReadCountWidth = ReadSlotWidth + 1;
  localparam int unsigned BeatIdxWidth = $clog2(BeatsPerPiece);
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned ByteCountWidth = $clog2(FlitBytes + 1);
  localparam int unsigned ReadWords = ReadSlots * BeatsPerPiece;
  localparam int unsigned ReadAddrWidth = $clog2(ReadWords);
  localparam int unsigned BankWords = 32;
  localparam int unsigned BankAddrWidth = $clog2(BankWords);
  localparam int unsigned ReadBanks = ReadWords / BankWords;
  localparam int unsigned BankSelWidth = (ReadBanks > 1) ? $clog2(ReadBanks) : 1;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [ReadSlotWidth-1:0] read_slot_t;
  typedef logic [ReadSlots-1:0] read_mask_t;
  typedef logic [ReadCountWidth-1:0] read_count_t;
  typedef logic [FlitIdxWidth:0] flit_count_t;
  typedef logic [ByteCountWidth-1:0] byte_count_t;
  typedef logic [ReadAddrWidth-1:0] read_addr_t;
  typedef logic [BankSelWidth-1:0] bank_sel_t;

  typedef struct packed {
    seq_t       seq;
    step_t      step;
    piece_t     piece;
    piece_len_t len;
    logic       from_src;
    logic       last;
    logic       fwd;
    slot_t      slot;
  } packet_t;

  typedef enum logic [1:0] {
    FlitCtrl = 2'd0,
    FlitHead = 2'd1,
    FlitRead = 2'd2,
    FlitFwd  = 2'd3
  } source_e;

  // Flit on its way into the output FIFO, with what the counters need
  typedef struct packed {
    flit_t flit;
    logic  data_head;
    logic  retx;
    logic  ctrl;
    kind_e kind;
  } out_t;

  // Lowest free read-buffer slot
  function automatic read_slot_t lowest_free(input read_mask_t used);
    read_slot_t slot;
    slot = '0;
    for (int index = ReadSlots - 1; index >= 0; index--) begin
      if (!used[index]) begin
        slot = read_slot_t'(index);
      end
    end
    return slot;
  endfunction

  // Sequence number below the acknowledged count. Queued packets lie within
  // two windows of the count (stale ones are dropped anyway), so a few low
  // bits decide.
  function automatic logic seq_before(input seq_t seq, input seq_t acked);
    logic [NearWidth-1:0] distance;
    distance = NearWidth'(seq - acked);
    return distance[NearWidth-1];
  endfunction

  // Packet queues
  packet_t      push_packet;
  packet_t      retx_head;
  logic         retx_valid;
  logic         retx_stale;
  logic         retx_pop;
  packet_t      new_head;
  logic         new_valid;
  logic         new_stale;
  logic         new_pop;
  logic         retx_ready;
  logic         retx_ready_q;
  logic         retx_discard;
  logic         retx_act;
  logic         retx_go;
  logic         new_ready;
  logic         new_ready_q;
  logic         new_discard;
  logic         new_act;
  logic         new_go;
  logic         discard;
  packet_t      head;

  // Read buffer
  read_mask_t   used_q;
  read_mask_t   complete_q;
  read_count_t  used_count_q;
  logic [BeatIdxWidth-1:0] beat_q;
  read_slot_t   read_slot;
  logic         read_free;
  read_slot_t   read_free_slot;
  read_addr_t   read_waddr;
  read_addr_t   read_raddr;
  logic         read_re;
  logic [ReadBanks-1:0][FlitsPerBeat-1:0][DataWidth-1:0] read_word;
  logic [DataWidth-1:0] read_flit;

  // Generator
  logic         in_packet_q;
  logic         held;
  read_mask_t   held_mask;
  flit_count_t  flit_q;
  flit_count_t  flits_q;
  piece_len_t   len_q;
  logic         fwd_q;
  slot_t        slot_q;
  logic         credit;
  logic         send_ctrl;
  logic         send_head;
  logic         send_body;
  logic         body_last;
  piece_len_t   body_left;
  byte_count_t  body_bytes;
  logic [DataWidth-1:0] head_word;
  logic [DataWidth-1:0] ctrl_word;
  kz_ar_head_t  data_head;
  kz_ar_data_fields_t data_fields;

  // Generated flit, one cycle before the FIFO
  logic         gen_valid_q;
  source_e      gen_source_q;
  logic [DataWidth-1:0] gen_word_q;
  logic         gen_half_q;
  bank_sel_t    gen_bank_q;
  logic         gen_last_q;
  byte_count_t  gen_bytes_q;
  logic         gen_retx_q;
  kind_e        gen_kind_q;
  logic [DataWidth-1:0] gen_data;
  logic [DataWidth-1:0] body_mask;
  out_t         out_push;
  out_t         out_head;
  logic         out_empty;
  logic         out_pop;
  logic [OutCountWidth-1:0] out_count;
  kz_ar_events_t events_q;

  // Packet queues
  always_comb begin
    push_packet          = '0;
    push_packet.seq      = push_seq_i;
    push_packet.step     = push_step_i;
    push_packet.piece    = push_piece_i;
    push_packet.len      = push_len_i;
    push_packet.from_src = push_from_src_i;
    push_packet.last     = push_last_i;
    push_packet.fwd      = push_fwd_i;
    push_packet.slot     = push_slot_i;
  end

  // Resends need no admission ahead of issue
  /* verilator lint_off PINCONNECTEMPTY */
  kz_ar_tx_queue #(
    .Depth (QueueDepth),
    .data_t(packet_t)
  ) u_retx_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(flush_i),
    .clear_i(clear_i),
    .push_i (push_retx_i),
    .wdata_i(push_packet),
    .ready_o(push_retx_ready_o),
    .spare_o(),
    .pop_i  (retx_pop),
    .rdata_o(retx_head),
    .valid_o(retx_valid),
    .stale_o(retx_stale)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  kz_ar_tx_queue #(
    .Depth (QueueDepth),
    .data_t(packet_t)
  ) u_new_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(flush_i),
    .clear_i(clear_i),
    .push_i (push_new_i),
    .wdata_i(push_packet),
    .ready_o(push_new_ready_o),
    .spare_o(push_new_spare_o),
    .pop_i  (new_pop),
    .rdata_o(new_head),
    .valid_o(new_valid),
    .stale_o(new_stale)
  );

  // Queue heads whose data is in, registered. A head that is popped reads
  // not ready in the next cycle, which costs nothing, because the next
  // boundary is at least two cycles after a head flit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retx_ready_q <= 1'b0;
      new_ready_q  <= 1'b0;
    end else if (clear_i) begin
      retx_ready_q <= 1'b0;
      new_ready_q  <= 1'b0;
    end else begin
      retx_ready_q <= retx_valid && !retx_pop && complete_q[retx_head.slot[ReadSlotWidth-1:0]];
      new_ready_q  <= new_valid && !new_pop &&
          (new_head.fwd || complete_q[new_head.slot[ReadSlotWidth-1:0]]);
    end
  end

  // Choice at a packet boundary. A packet is dropped instead of sent when its
  // stream is gone or the ack has overtaken it. The flush cycle itself drops
  // too, because the phase fields that the head flit takes may already be the
  // next stream's. A resend that is ready goes before any new packet, and a
  // new packet also needs the window open. A failed stream sends nothing in
  // the cycle before the stop clears its queues.
  assign retx_ready = retx_ready_q;
  assign retx_discard = flush_i || retx_stale || seq_before(retx_head.seq, acked_i);
  assign retx_act = !in_packet_q && retx_valid && retx_ready;
  assign retx_go = retx_act && (retx_discard || (credit && !ctrl_valid_i && !failed_i));

  assign new_ready = new_ready_q;
  assign new_discard = flush_i || new_stale || seq_before(new_head.seq, acked_i);
  assign new_act = !in_packet_q && !retx_act && new_valid && new_ready;
  assign new_go = new_act && (new_discard || (credit && !ctrl_valid_i && send_open_i));

  assign retx_pop = retx_go;
  assign new_pop = new_go;
  assign discard = (retx_go && retx_discard) || (new_go && new_discard);
  assign head = retx_act ? retx_head : new_head;

  // A clear keeps the slot of the packet on its way out, which the packet
  // still reads and frees at its end as usual
  assign held = in_packet_q && !(send_body && body_last);
  assign fwd_hold_o = held && fwd_q;

  always_comb begin
    held_mask = '0;
    held_mask[slot_q[ReadSlotWidth-1:0]] = held && !fwd_q;
  end

  // Read buffer. Slots are taken lowest first and freed in any order, and
  // the data comes back in request order with the slot as its tag.
  assign read_slot = lowest_free(used_q);
  assign read_slot_o = read_slot;
  assign read_room_retx_o = used_count_q < read_count_t'(ReadSlots);
  // New packets are admitted with three slots free, so that the one being
  // issued still leaves a slot to resends. New packets held by a closed window
  // must never keep out the resend that opens it.
  assign read_spare_o = used_count_q < read_count_t'(ReadSlots - 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q       <= '0;
      complete_q   <= '0;
      used_count_q <= '0;
      beat_q       <= '0;
    end else if (clear_i) begin
      used_q       <= held_mask;
      complete_q   <= held_mask;
      used_count_q <= read_count_t'(held && !fwd_q);
      beat_q       <= '0;
    end else begin
      if (rd_data_valid_i) begin
        beat_q <= rd_data_i.last ? '0 : beat_q + 1'b1;
        if (rd_data_i.last) begin
          complete_q[rd_data_i.tag[ReadSlotWidth-1:0]] <= 1'b1;
        end
      end
      if (read_alloc_i) begin
        used_q[read_slot] <= 1'b1;
      end
      if (read_free) begin
        used_q[read_free_slot]     <= 1'b0;
        complete_q[read_free_slot] <= 1'b0;
      end
      used_count_q <= used_count_q + read_count_t'(read_alloc_i) - read_count_t'(read_free);
    end
  end

  // Storage in banks of 32 words and one column per flit of a beat, the
  // shape of the register-file macros. A body flit reads one column of one bank.
  assign read_waddr = {rd_data_i.tag[ReadSlotWidth-1:0], beat_q};
  assign read_raddr = {slot_q[ReadSlotWidth-1:0], flit_q[FlitIdxWidth-1:1]};
  assign read_re = send_body && !fwd_q;

  for (genvar bank = 0; bank < ReadBanks; bank++) begin : g_read_bank
    for (genvar column = 0; column < FlitsPerBeat; column++) begin : g_column
      kz_ram_1r1w #(
        .Words(BankWords),
        .Width(DataWidth)
      ) u_read_buffer (
        .clk_i  (clk_i),
        .we_i   (rd_data_valid_i && (int'(read_waddr) >> BankAddrWidth) == bank),
        .waddr_i(read_waddr[BankAddrWidth-1:0]),
        .wdata_i(rd_data_i.data[column*DataWidth+:DataWidth]),
        .re_i   (read_re && (int'(read_raddr) >> BankAddrWidth) == bank &&
                 int'(flit_q[0]) == column),
        .raddr_i(read_raddr[BankAddrWidth-1:0]),
        .rdata_o(read_word[bank][column])
      );
    end
  end

  assign read_flit = read_word[gen_bank_q][gen_half_q];

  // Generator. The FIFO count and the flit in flight give the credit, so the
  // port's ready never reaches this logic.
  assign credit = (out_count + OutCountWidth'(gen_valid_q)) < OutCountWidth'(OutDepth);
  assign send_ctrl = credit && !in_packet_q && ctrl_valid_i;
  assign send_head = (retx_go || new_go) && !discard;
  assign send_body = credit && in_packet_q;
  assign body_last = flit_q == flits_q - 1'b1;

  assign read_free = (send_body && body_last && !fwd_q) || (discard && !head.fwd);
  assign read_free_slot = discard ? head.slot[ReadSlotWidth-1:0] : slot_q[ReadSlotWidth-1:0];
  assign fwd_free_o = (send_body && body_last && fwd_q) || (discard && head.fwd);
  assign fwd_free_slot_o = discard ? head.slot[FwdSlotWidth-1:0] : slot_q[FwdSlotWidth-1:0];
  assign fwd_read_o = send_body && fwd_q;
  assign fwd_read_slot_o = slot_q[FwdSlotWidth-1:0];
  assign fwd_read_flit_o = flit_q[FlitIdxWidth-1:0];
  assign ctrl_pop_o = send_ctrl;

  // New packets leave in sequence order, and the window records them as sent.
  // Registered, to keep the window's table off the choice above. The window
  // sees a new packet a cycle late, which no second head can use, because the
  // next head is at least two cycles away.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_new_o <= 1'b0;
    end else begin
      sent_new_o <= send_head && !retx_act && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_head) begin
      sent_seq_o      <= head.seq;
      sent_piece_o    <= head.piece;
      sent_step_o     <= head.step;
      sent_from_src_o <= head.from_src;
      sent_last_o     <= head.last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      flit_q      <= '0;
      flits_q     <= '0;
      len_q       <= '0;
      fwd_q       <= 1'b0;
      slot_q      <= '0;
    end else if (send_head) begin
      in_packet_q <= 1'b1;
      flit_q      <= '0;
      flits_q     <= body_flits(head.len);
      len_q       <= head.len;
      fwd_q       <= head.fwd;
      slot_q      <= head.slot;
    end else if (send_body) begin
      in_packet_q <= !body_last;
      flit_q      <= flit_q + 1'b1;
    end
  end

  // Head and control flits: destination in the low bits of the router header,
  // the rest of that header zero, engine header above
  always_comb begin
    data_fields          = '0;
    data_fields.piece    = head.piece;
    data_fields.seq      = head.seq;
    data_fields.step     = head.step;
    data_head            = '0;
    data_head.coll_bit   = 1'b1;
    data_head.kind       = KindData;
    data_head.coll       = coll_i;
    data_head.phase      = phase_i;
    data_head.fields     = KindFieldsWidth'(data_fields);
    head_word            = '0;
    head_word[NodeWidth-1:0] = succ_i;
    head_word[DataWidth-1:HeaderWidth] = data_head;
    ctrl_word            = '0;
    ctrl_word[NodeWidth-1:0] = ctrl_i.dest;
    ctrl_word[DataWidth-1:HeaderWidth] = ctrl_i.head;
  end

  // Bytes of the piece in this body flit, the rest of a short last flit is zeroed
  assign body_left = len_q - piece_len_t'({flit_q, $clog2(FlitBytes)'(0)});
  assign body_bytes = (body_left >= piece_len_t'(FlitBytes)) ? byte_count_t'(FlitBytes) :
      byte_count_t'(body_left);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_valid_q <= 1'b0;
    end else begin
      gen_valid_q <= send_ctrl || send_head || send_body;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_ctrl) begin
      gen_source_q <= FlitCtrl;
      gen_word_q   <= ctrl_word;
      gen_last_q   <= 1'b1;
      gen_retx_q   <= 1'b0;
      gen_kind_q   <= ctrl_i.head.kind;
    end else if (send_head) begin
      gen_source_q <= FlitHead;
      gen_word_q   <= head_word;
      gen_last_q   <= 1'b0;
      gen_retx_q   <= retx_act;
      gen_kind_q   <= KindData;
    end else begin
      gen_source_q <= fwd_q ? FlitFwd : FlitRead;
      gen_half_q   <= flit_q[0];
      gen_bank_q   <= bank_sel_t'(read_raddr >> BankAddrWidth);
      gen_last_q   <= body_last;
      gen_bytes_q  <= body_bytes;
    end
  end

  // Data stage
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < FlitBytes; byte_index++) begin
      body_mask[8*byte_index+:8] = {8{byte_count_t'(byte_index) < gen_bytes_q}};
    end
    unique case (gen_source_q)
      FlitCtrl, FlitHead: gen_data = gen_word_q;
      FlitRead: gen_data = read_flit & body_mask;
      default: gen_data = fwd_rdata_i & body_mask;
    endcase
  end

  always_comb begin
    out_push           = '0;
    out_push.flit.data = gen_data;
    out_push.flit.last = gen_last_q;
    out_push.data_head = gen_source_q == FlitHead;
    out_push.retx      = gen_source_q == FlitHead && gen_retx_q;
    out_push.ctrl      = gen_source_q == FlitCtrl;
    out_push.kind      = gen_kind_q;
  end

  // The credit keeps the FIFO from filling, so full stays open
  /* verilator lint_off PINCONNECTEMPTY */
  kz_fifo #(
    .Depth (OutDepth),
    .data_t(out_t)
  ) u_out_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (gen_valid_q),
    .wdata_i(out_push),
    .pop_i  (out_pop),
    .rdata_o(out_head),
    .empty_o(out_empty),
    .full_o (),
    .count_o(out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign eng_tx_o = out_head.flit;
  assign eng_tx_valid_o = !out_empty;
  assign out_pop = eng_tx_valid_o && eng_tx_ready_i;

  // Counter pulses as flits leave
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q                <= '0;
      events_q[CntDataSent]   <= out_pop && out_head.data_head;
      events_q[CntRetransmit] <= out_pop && out_head.retx;
      events_q[CntCtrlSent]   <= out_pop && out_head.ctrl;
      events_q[CntWaitSent]   <= out_pop && out_head.ctrl && out_head.kind == KindWait;
      events_q[CntProbeSent]  <= out_pop && out_head.ctrl && out_head.kind == KindProbe;
      events_q[CntAbortSent]  <= out_pop && out_head.ctrl && out_head.kind == KindAbort;
    end
  end

  assign events_o = events_q;

  // Only the slot and the last flag of read data matter here
  /* verilator lint_off UNUSEDSIGNAL */
  rd_data_t rd_data_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rd_data_unused = rd_data_i;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    a_sizes :
    assert (ReadSlots == (1 << ReadSlotWidth) && ReadSlots > 2 &&
            BeatsPerPiece * FlitsPerBeat == FlitsPerPiece && ReadWords % BankWords == 0)
    else $fatal(1, "read slots must be a power of two and fill whole banks");
  end

  a_control_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !in_packet_q && ctrl_valid_i && credit |-> send_ctrl && !send_head);
  a_never_acked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_head |-> !seq_before(head.seq, acked_i));
  a_new_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_head && !retx_act |-> send_open_i);
  a_no_head_while_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) failed_i |-> !send_head);
  a_one_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(send_ctrl && send_head));
  a_alloc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_alloc_i |-> read_room_retx_o);
  a_read_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_data_valid_i |-> used_q[rd_data_i.tag[ReadSlotWidth-1:0]] &&
      !complete_q[rd_data_i.tag[ReadSlotWidth-1:0]]);
  a_free_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_free |-> used_q[read_free_slot] && complete_q[read_free_slot]);
  a_body_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_packet_q |-> flit_q < flits_q && flits_q <= flit_count_t'(FlitsPerPiece));
  a_ready_heads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (retx_ready_q |-> retx_valid && complete_q[retx_head.slot[ReadSlotWidth-1:0]]) and
    (new_ready_q |-> new_valid && (new_head.fwd || complete_q[new_head.slot[ReadSlotWidth-1:0]])));
  a_resend_from_memory :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retx_valid |-> !retx_head.fwd);
  a_port_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_tx_valid_o && !eng_tx_ready_i |=> eng_tx_valid_o && $stable(eng_tx_o));
  a_flit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_tx_valid_o |-> !$isunknown(eng_tx_o));
  a_out_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gen_valid_q |-> out_count < OutCountWidth'(OutDepth) || out_pop);
`endif

endmodule
