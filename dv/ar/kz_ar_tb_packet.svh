// One packet on a local port, as the network model and the host model carry it

class kz_ar_tb_packet;
  bit [127:0]  flits[$];
  int          from;
  bit          reinject;
  bit [1:0]    cause;
  int unsigned shown_at;
  int unsigned taken_at;
  int unsigned deliver_at;
  int unsigned arrived_at;
  int unsigned serial;

  static int unsigned next_serial = 0;

  function new();
    serial = next_serial++;
  endfunction

  function kz_ar_tb_packet copy();
    kz_ar_tb_packet other = new();
    other.flits = flits;
    other.from = from;
    other.reinject = reinject;
    other.cause = cause;
    other.shown_at = shown_at;
    other.taken_at = taken_at;
    other.deliver_at = deliver_at;
    return other;
  endfunction

  // One-flit engine packet as the router delivers it, for packets the testbench makes up
  static function kz_ar_tb_packet control(kind_e kind, int unsigned src, int unsigned dest, int unsigned coll,
                                          int unsigned phase, bit [KindFieldsWidth-1:0] fields = '0);
    kz_ar_tb_packet packet = new();
    kz_ar_head_t head;
    bit [HeaderWidth-1:0] router = '0;
    head = '0;
    head.coll_bit = 1'b1;
    head.kind = kind;
    head.coll = coll;
    head.phase = phase_e'(phase);
    head.fields = fields;
    router[NodeWidth-1:0] = dest;
    router[2*NodeWidth-1:NodeWidth] = src;
    packet.flits.push_back({head, router});
    return packet;
  endfunction

  function bit engine();
    return flits[0][HeaderWidth];
  endfunction

  function int unsigned dest();
    return flits[0][NodeWidth-1:0];
  endfunction

  function int unsigned src();
    return flits[0][2*NodeWidth-1:NodeWidth];
  endfunction

  function kz_ar_head_t head();
    return head_of(flits[0]);
  endfunction

  function kind_e kind();
    kz_ar_head_t h = head();
    return h.kind;
  endfunction

  function int unsigned coll();
    kz_ar_head_t h = head();
    return h.coll;
  endfunction

  function int unsigned phase();
    kz_ar_head_t h = head();
    return h.phase;
  endfunction

  function kz_ar_data_fields_t data_fields();
    kz_ar_head_t h = head();
    return kz_ar_data_fields_t'(h.fields[$bits(kz_ar_data_fields_t)-1:0]);
  endfunction

  function kz_ar_ack_fields_t ack_fields();
    kz_ar_head_t h = head();
    return kz_ar_ack_fields_t'(h.fields[$bits(kz_ar_ack_fields_t)-1:0]);
  endfunction

  function kz_ar_abort_fields_t abort_fields();
    kz_ar_head_t h = head();
    return kz_ar_abort_fields_t'(h.fields);
  endfunction

  function string describe();
    kz_ar_head_t h;
    if (!engine())
      return $sformatf("host packet %03h->%03h, %0d flits", src(), dest(), flits.size());
    h = head();
    case (h.kind)
      KindData: begin
        kz_ar_data_fields_t d = data_fields();
        return $sformatf("data %03h->%03h coll %0d phase %0d step %0d seq %0d piece %0d, %0d flits", src(),
                         dest(), h.coll, h.phase, d.step, d.seq, d.piece, flits.size());
      end
      KindAck: begin
        kz_ar_ack_fields_t a = ack_fields();
        return $sformatf("ack %03h->%03h coll %0d phase %0d count %0d bitmap %08h whole %b", src(), dest(),
                         h.coll, h.phase, a.count, a.bitmap, a.whole);
      end
      KindAbort: begin
        kz_ar_abort_fields_t a = abort_fields();
        return $sformatf("abort %03h->%03h coll %0d cause %0d origin %03h", src(), dest(), h.coll, a.cause,
                         a.origin);
      end
      default:
        return $sformatf("%s %03h->%03h coll %0d phase %0d", h.kind.name(), src(), dest(), h.coll, h.phase);
    endcase
  endfunction
endclass
