// Reference model of the segmenter testbench: packets, expected copies and a cell parser.
package seg_tb_pkg;
  import chb_pkg::*;

  localparam int CauseNone = 0;
  localparam int CauseLength = 1;
  localparam int CauseHostErr = 2;
  localparam int CauseMissing = 3;

  localparam int FateOk = 0;
  localparam int FateRunt = 1;
  localparam int FateBadDest = 2;
  localparam int FateEmpty = 3;

  // CRC-32C, TABLE DRIVEN
  int unsigned crc_table[256];

  function automatic void crc_init();
    for (int i = 0; i < 256; i++) begin
      int unsigned c;
      c = i;
      for (int k = 0; k < 8; k++) c = (c & 1) ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
      crc_table[i] = c;
    end
  endfunction

  function automatic int unsigned crc_bytes(const ref byte unsigned data[PayloadBytes]);
    int unsigned c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < PayloadBytes; i++) c = crc_table[(c^data[i])&8'hFF] ^ (c >> 8);
    return ~c;
  endfunction

  // HOST PACKET
  class pkt_c;
    int id;
    int dest;
    int port;
    int cls;
    int len;  // declared
    bit mcast;
    int group;
    bit err;
    bit missing;  // no end on the bus, a new start closes it
    byte unsigned data[$];  // bytes on the bus, counted by the segmenter
    int fate;
    int dests[$];
    int cause;

    function automatic void finish(input int adapter_count, input bit [NumAdapters-1:0] bitmap);
      int rcv;
      rcv   = data.size();
      cause = missing ? CauseMissing : err ? CauseHostErr : (rcv != len) ? CauseLength : CauseNone;
      dests.delete();
      if (len < MinPktBytes || len > MaxPktBytes) begin
        fate = FateRunt;
      end else if (mcast) begin
        for (int d = 0; d < NumAdapters; d++) begin
          if (bitmap[d] && d < adapter_count) dests.push_back(d);
        end
        fate = (Multicast && dests.size() > 0) ? FateOk : FateEmpty;
        if (fate != FateOk) dests.delete();
      end else if (dest >= adapter_count || dest >= NumAdapters) begin
        fate = FateBadDest;
      end else begin
        fate = FateOk;
        dests.push_back(dest);
      end
    endfunction
  endclass

  // ONE COPY OF A PACKET FOR ONE VOQ
  class copy_c;
    pkt_c pkt;
    int voq;
    int req_cycle;
    bit requested;
    bit refused;
    int cells;
    bit may_lose_adm;
    bit may_lose_flush;
    bit delivered;
    bit lost;
    byte unsigned stream[$];  // declared length: bytes cut or padded

    function new(pkt_c p, int d);
      int take;
      pkt  = p;
      voq  = (d << ClassW) | (p.cls & (NumClasses - 1));
      take = (p.data.size() < p.len) ? p.data.size() : p.len;
      for (int i = 0; i < take; i++) stream.push_back(p.data[i]);
      while (stream.size() < p.len) stream.push_back(8'h00);
    endfunction

    function automatic bit bad();
      return pkt.cause != CauseNone;
    endfunction

    // The mark is in the in-cell header when that header's cell was still open at the end.
    function automatic bit mark_in_header(int ich_pos);
      int seen;
      int pos;
      seen = (pkt.data.size() < pkt.len) ? pkt.data.size() : pkt.len;
      pos  = ich_pos + IchBytes + seen;
      return (pos < PayloadBytes) || (pos == PayloadBytes && pkt.data.size() >= pkt.len);
    endfunction
  endclass

  // PARSER AND CHECKER OF ONE VOQ'S CELLS
  class voq_c;
    int voq;
    copy_c exp[$];
    int cells;
    int admitted_cells;
    int returned_cells;
    int delivered;
    int lost_adm;
    int lost_flush;
    int errors;
    int cause_count[4];
    bit flushed;  // a flush hit this VOQ, so a cut stream is allowed
    // packet being rebuilt
    bit open;
    int ich_len;
    int ich_port;
    int ich_cls;
    bit ich_bad;
    int ich_pos;
    bit cb_seen;
    byte unsigned got[$];

    function new(int v);
      voq = v;
    endfunction

    function automatic void fail(string msg);
      errors++;
      if (errors < 20) $display("ERROR voq %0d: %s", voq, msg);
    endfunction

    // Take the expected copy that a delivered packet must match, skipping lost ones.
    function automatic void complete(bit last_cb);
      bit matched;
      matched = 0;
      while (!matched && exp.size() > 0) begin
        copy_c c;
        bit same;
        c = exp[0];
        same = !c.refused && c.pkt.len == ich_len && (c.pkt.port & 15) == ich_port &&
               (c.pkt.cls & 7) == ich_cls && got.size() == c.stream.size();
        for (int i = 0; same && i < got.size(); i++) same = (got[i] == c.stream[i]);
        if (same) begin
          bit bad_seen;
          matched = 1;
          c.delivered = 1;
          delivered++;
          cause_count[c.pkt.cause]++;
          void'(exp.pop_front());
          bad_seen = ich_bad || cb_seen;
          if (bad_seen != c.bad()) begin
            fail($sformatf("packet %0d bad mark %0d, expected %0d", c.pkt.id, bad_seen, c.bad()));
          end else if (c.bad()) begin
            bit in_hdr;
            in_hdr = c.mark_in_header(ich_pos);
            if (ich_bad != in_hdr || last_cb == in_hdr) begin
              fail($sformatf(
                   "packet %0d marked in header %0d, end cell %0d, expected header %0d",
                   c.pkt.id,
                   ich_bad,
                   last_cb,
                   in_hdr
                   ));
            end
          end
        end else if (c.refused || c.may_lose_adm || c.may_lose_flush) begin
          c.lost = 1;
          if (c.may_lose_flush && !c.refused) lost_flush++;
          else if (!c.refused) lost_adm++;
          void'(exp.pop_front());
        end else begin
          fail($sformatf(
               "delivered packet (len %0d) does not match expected packet %0d (len %0d)",
               ich_len,
               c.pkt.id,
               c.pkt.len
               ));
          matched = 1;
        end
      end
      if (!matched) fail($sformatf("delivered packet (len %0d) with nothing expected", ich_len));
      open = 0;
      got.delete();
    endfunction

    function automatic void take_cell(icell_t c);
      byte unsigned pay[PayloadBytes];
      int fill;
      int fo;
      int q;
      int nich;
      bit ends_at_packet_end;
      cells++;
      if (cells + returned_cells > admitted_cells) fail("cell beyond the cells admitted");
      for (int i = 0; i < PayloadBytes; i++) pay[i] = c.payload[8*i+:8];
      fill = c.meta.fill;
      fo   = c.meta.first_offset;
      if (crc_bytes(pay) != c.pcrc) fail("payload CRC");
      for (int i = fill; i < PayloadBytes; i++)
      if (pay[i] != 0) begin
        fail($sformatf("byte %0d beyond fill %0d not zero", i, fill));
        break;
      end
      if (fill == 0) begin
        fail("cell without payload");
        return;
      end
      if (fill > PayloadBytes) begin
        fail("fill above 236");
        return;
      end
      q = 0;
      nich = 0;
      ends_at_packet_end = 0;

      // bytes continuing the open packet
      if (open) begin
        int cont;
        cont = (fo == 255) ? fill : fo;
        if (cont == 0) begin
          if (!flushed) fail("open packet abandoned without a flush");
          open = 0;
          got.delete();
          ends_at_packet_end = 1;
        end else begin
          int need;
          need = ich_len - got.size();
          if (c.meta.cont_bad) cb_seen = 1;
          if (cont > need) begin
            fail($sformatf("%0d continuing bytes for %0d missing", cont, need));
            cont = need;
          end
          for (int i = 0; i < cont; i++) got.push_back(pay[i]);
          q = cont;
          if (got.size() == ich_len) begin
            complete(c.meta.cont_bad);
            ends_at_packet_end = 1;
          end else if (fo != 255) begin
            if (!flushed) fail("new packet starts before the open one is complete");
            open = 0;
            got.delete();
            q = fo;
          end
        end
      end else begin
        if (c.meta.cont_bad) fail("continuing-bad flag with no open packet");
        if (fo != 0) fail($sformatf("first offset %0d with no open packet", fo));
        q = (fo == 255) ? fill : fo;
      end

      // packets starting in this cell
      while (q < fill) begin
        logic [63:0] ich;
        int take;
        if (fill - q < IchBytes) begin
          fail("in-cell header straddles the cell end");
          break;
        end
        for (int b = 0; b < IchBytes; b++) ich[8*b+:8] = pay[q+b];
        if (ich[63:22] != 0) fail("in-cell header reserved bits");
        nich++;
        open = 1;
        got.delete();
        ich_len  = ich[13:0];
        ich_port = ich[17:14];
        ich_cls  = ich[20:18];
        ich_bad  = ich[21];
        ich_pos  = q;
        cb_seen  = 0;
        q += IchBytes;
        ends_at_packet_end = 0;
        if (ich_len == 0) begin
          fail("zero length in-cell header");
          break;
        end
        take = (ich_len < fill - q) ? ich_len : fill - q;
        for (int i = 0; i < take; i++) got.push_back(pay[q+i]);
        q += take;
        if (got.size() == ich_len) begin
          complete(0);
          ends_at_packet_end = 1;
        end
      end

      if (c.meta.charge != fill - IchBytes * nich) begin
        fail($sformatf("charge %0d, fill %0d, headers %0d", c.meta.charge, fill, nich));
      end
      if (fill < PayloadBytes && !ends_at_packet_end) fail("short cell ends inside a packet");
      if (!Packing) begin
        if (nich > 1) fail("two packets in one cell without packing");
        if (nich == 1 && fo != 0) fail("packet not at offset 0 without packing");
      end
    endfunction

    // Admitted cells given back by the segmenter.
    function automatic void take_return(int n);
      if (n == 0) fail("return of no cells");
      returned_cells += n;
      if (cells + returned_cells > admitted_cells) fail("return beyond the cells admitted");
    endfunction

    // Everything left must have been refused or lost in a stated window.
    function automatic void drain_check();
      if (open && !flushed) fail($sformatf("packet of length %0d left incomplete", ich_len));
      while (exp.size() > 0) begin
        copy_c c;
        c = exp.pop_front();
        if (c.refused) begin
          c.lost = 1;
        end else if (c.may_lose_flush) begin
          c.lost = 1;
          lost_flush++;
        end else if (c.may_lose_adm) begin
          c.lost = 1;
          lost_adm++;
        end else begin
          fail($sformatf("packet %0d (len %0d) never delivered", c.pkt.id, c.pkt.len));
        end
      end
    endfunction
  endclass

endpackage
