// Forward queue: results of the receiver that the transmitter sends on
//
// Pieces are written in receive order into slots of eight flits, and the issue
// side takes them in the same order, skipping a piece that the transmitter has
// already read back from memory. A slot stays busy until the packet built from
// it has left, which can be after later slots are freed, so every slot has its
// own busy bit. A flush drops the pieces not yet issued and the rest of a piece
// still being written, and a clear (stop of the collective) frees every slot
// but the one being sent.
module kz_ar_tx_fwd
  import kz_pkg::*;
  import kz_ar_pkg::*;
#(
  parameter  kz_ar_cfg_t  Cfg       = KzArDefaultCfg,
  parameter  type         flit_t    = kz_ar_flit_t,
  localparam int unsigned Slots     = Cfg.FwdSlots,
  localparam int unsigned SlotWidth = $clog2(Slots)
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  flit_t                      fwd_i,
  input  seq_t                       fwd_seq_i,
  input  logic                       fwd_valid_i,
  output logic                       fwd_ready_o,
  output logic                       fwd_room_o,
  input  logic                       flush_i,
  input  logic                       clear_i,
  input  logic                       hold_i,
  output logic                       head_valid_o,
  output seq_t                       head_seq_o,
  output logic [      SlotWidth-1:0] head_slot_o,
  output logic                       writing_o,
  output seq_t                       writing_seq_o,
  input  logic                       take_i,
  input  logic                       skip_i,
  input  logic                       free_i,
  input  logic [      SlotWidth-1:0] free_slot_i,
  input  logic                       drop_i,
  input  logic [      SlotWidth-1:0] drop_slot_i,
  input  logic                       read_i,
  input  logic [      SlotWidth-1:0] read_slot_i,
  input  logic [   FlitIdxWidth-1:0] read_flit_i,
  output logic [      DataWidth-1:0] rdata_o
);

  localparam int unsigned Words = Slots * FlitsPerPiece;
  localparam int unsigned AddrWidth = SlotWidth + FlitIdxWidth;
  localparam int unsigned BankWords = 32;
  localparam int unsigned BankAddrWidth = $clog2(BankWords);
  localparam int unsigned Banks = Words / BankWords;
  localparam int unsigned BankSelWidth = (Banks > 1) ? $clog2(Banks) : 1;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [Slots-1:0] slot_mask_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [BankSelWidth-1:0] bank_sel_t;

  slot_mask_t         busy_q;
  slot_mask_t         ready_q;
  seq_t [Slots-1:0]   seq_q;
  slot_t              write_slot_q;
  logic [FlitIdxWidth-1:0] write_flit_q;
  logic               writing_q;
  logic               skip_q;
  slot_t              issue_slot_q;

  logic               accept;
  logic               store;
  logic               in_piece_after;
  slot_mask_t         busy_d;
  slot_mask_t         ready_d;
  addr_t              waddr;
  addr_t              raddr;
  bank_sel_t          read_bank_q;
  logic [Banks-1:0][DataWidth-1:0] bank_rdata;

  // Write side. A slot is claimed by the first flit of its piece.
  assign fwd_ready_o = writing_q || skip_q || !busy_q[write_slot_q];
  assign fwd_room_o = writing_q ? !busy_q[write_slot_q+1'b1] : !busy_q[write_slot_q];
  assign accept = fwd_valid_i && fwd_ready_o;
  assign store = accept && !skip_q;
  assign in_piece_after = (writing_q || skip_q || accept) && !(accept && fwd_i.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
      write_flit_q <= '0;
      writing_q    <= 1'b0;
      skip_q       <= 1'b0;
    end else if (clear_i) begin
      // The receiver abandons its piece at a stop, so nothing is left to skip
      write_slot_q <= '0;
      write_flit_q <= '0;
      writing_q    <= 1'b0;
      skip_q       <= 1'b0;
    end else if (flush_i) begin
      write_flit_q <= '0;
      writing_q    <= 1'b0;
      skip_q       <= in_piece_after;
    end else if (skip_q) begin
      skip_q <= !(accept && fwd_i.last);
    end else if (store) begin
      if (fwd_i.last) begin
        write_slot_q <= write_slot_q + 1'b1;
        write_flit_q <= '0;
        writing_q    <= 1'b0;
      end else begin
        write_flit_q <= write_flit_q + 1'b1;
        writing_q    <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store && !writing_q) begin
      seq_q[write_slot_q] <= fwd_seq_i;
    end
  end

  // Slot states. Busy slots not yet issued are dropped by a flush, issued ones
  // are freed by their packet.
  always_comb begin
    busy_d  = busy_q;
    ready_d = ready_q;
    if (store) begin
      busy_d[write_slot_q] = 1'b1;
      if (fwd_i.last) begin
        ready_d[write_slot_q] = 1'b1;
      end
    end
    if (take_i || skip_i) begin
      ready_d[issue_slot_q] = 1'b0;
    end
    if (skip_i) begin
      busy_d[issue_slot_q] = 1'b0;
    end
    if (free_i) begin
      busy_d[free_slot_i] = 1'b0;
    end
    if (drop_i) begin
      busy_d[drop_slot_i] = 1'b0;
    end
    if (flush_i) begin
      busy_d = busy_q & ~ready_q;
      if (writing_q) begin
        busy_d[write_slot_q] = 1'b0;
      end
      if (free_i) begin
        busy_d[free_slot_i] = 1'b0;
      end
      if (drop_i) begin
        busy_d[drop_slot_i] = 1'b0;
      end
      ready_d = '0;
    end
    // A clear keeps only the slot of the packet on its way out, which the
    // output names on free_slot_i while it sends the packet
    if (clear_i) begin
      busy_d  = '0;
      ready_d = '0;
      busy_d[free_slot_i] = hold_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      ready_q      <= '0;
      issue_slot_q <= '0;
    end else begin
      busy_q  <= busy_d;
      ready_q <= ready_d;
      if (clear_i) begin
        issue_slot_q <= '0;
      end else if (flush_i) begin
        issue_slot_q <= write_slot_q;
      end else if (take_i || skip_i) begin
        issue_slot_q <= issue_slot_q + 1'b1;
      end
    end
  end

  // Issue side
  assign head_valid_o = ready_q[issue_slot_q];
  assign head_seq_o = seq_q[issue_slot_q];
  assign head_slot_o = issue_slot_q;
  assign writing_o = writing_q;
  assign writing_seq_o = seq_q[write_slot_q];

  // Storage in banks of 32 words, the depth of the register-file macros. A
  // slot is read only after it was issued, and written only before, so the two
  // ports never meet on one word.
  assign waddr = {write_slot_q, write_flit_q};
  assign raddr = {read_slot_i, read_flit_i};

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    kz_ram_1r1w #(
      .Words(BankWords),
      .Width(DataWidth)
    ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (store && (int'(waddr) >> BankAddrWidth) == bank),
      .waddr_i(waddr[BankAddrWidth-1:0]),
      .wdata_i(fwd_i.data),
      .re_i   (read_i && (int'(raddr) >> BankAddrWidth) == bank),
      .raddr_i(raddr[BankAddrWidth-1:0]),
      .rdata_o(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_bank_q <= bank_sel_t'(raddr >> BankAddrWidth);
    end
  end

  assign rdata_o = bank_rdata[read_bank_q];

  // Assertions
`ifndef SYNTHESIS
  initial begin
    a_slots_power_of_two :
    assert (Slots == (1 << SlotWidth) && AddrWidth == $clog2(Words) && Words % BankWords == 0)
    else $fatal(1, "forward slots must be a power of two and fill whole banks");
  end

  a_fwd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_valid_i && !fwd_ready_o |=> fwd_valid_i);
  a_take_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i || skip_i |-> head_valid_o);
  a_take_or_skip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_i && skip_i));
  a_free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_i |-> busy_q[free_slot_i] && !ready_q[free_slot_i]);
  a_drop_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop_i |-> busy_q[drop_slot_i] && !ready_q[drop_slot_i]);
  a_piece_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store && !fwd_i.last |-> write_flit_q != '1);
  a_seq_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store && writing_q |-> fwd_seq_i == seq_q[write_slot_q]);
  a_read_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_i |-> busy_q[read_slot_i] && !ready_q[read_slot_i]);
`endif

endmodule
