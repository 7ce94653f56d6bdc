// =============================================================================
// tb_ingwr_pkg.sv : packet record and storage format model
// =============================================================================

package tb_ingwr_pkg;

  import ctm_pkg::*;

  typedef enum int {
    PktGood,
    PktUserErr,
    PktPartialKeep,
    PktZeroLen,
    PktHoleKeep,
    PktOversize
  } pkt_kind_e;

  class tb_packet;
    int          id;
    int          pipe;
    pkt_kind_e   kind;
    int          length;
    int          queue;
    int          in_port;
    bit          ecn;
    bit          ect;
    byte unsigned data[];
    int          beats;
    bit          accepted;
    int          order;
    int          tag;
    int          seq;
    int          stg_line;
    int          buf_chan[$];
    longint      buf_addr[$];
    int          nodes[$];
    int          first_node;
    int          first_slot;
    bit          stg_bad;
  endclass

  // ---------------------------------------------------------------------------
  // Storage format
  // ---------------------------------------------------------------------------
  function automatic int cells_of(int length);
    return (length + HeaderBytes + BufferBytes - 1) / BufferBytes;
  endfunction

  function automatic int last_beats_of(int length);
    return ((length + HeaderBytes - 1) % BufferBytes) / BeatBytes + 1;
  endfunction

  // Header bytes: length, queue, {ecn, 0, in_port}, pad, check, zero
  function automatic byte unsigned header_byte(tb_packet pkt, int index);
    int flags;
    int check;
    flags = (int'(pkt.ecn) << 7) | pkt.in_port;
    check = 16'hC7A5 ^ (pkt.length & 16'hFFFF) ^ (pkt.queue & 16'hFFFF) ^ flags;
    case (index)
      0:       return byte'(pkt.length & 8'hFF);
      1:       return byte'((pkt.length >> 8) & 8'hFF);
      2:       return byte'(pkt.queue & 8'hFF);
      3:       return byte'((pkt.queue >> 8) & 8'hFF);
      4:       return byte'(flags);
      6:       return byte'(check & 8'hFF);
      7:       return byte'((check >> 8) & 8'hFF);
      default: return 8'h00;
    endcase
  endfunction

  function automatic byte unsigned stored_byte(tb_packet pkt, int offset);
    if (offset < HeaderBytes) begin
      return header_byte(pkt, offset);
    end
    return pkt.data[offset - HeaderBytes];
  endfunction

endpackage
