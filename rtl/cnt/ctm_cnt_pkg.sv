// =============================================================================
// ctm_cnt_pkg.sv : per-queue counter words and operations
// =============================================================================

package ctm_cnt_pkg;

  import ctm_pkg::*;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // Four banks per lane copy clear 16,384 rows in the 4,096-clock sweep
  localparam int unsigned BankWidth = 2;
  localparam int unsigned NumBanks = 1 << BankWidth;
  localparam int unsigned BankRows = NumQueues / NumBanks;
  localparam int unsigned RowWidth = (BankRows > 1) ? $clog2(BankRows) : 1;
  localparam int unsigned MaxCntWidth = CntByteWidth;

  // Slots of a lane: the admission update and one software access
  localparam int unsigned NumSlots = 2;

  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [RowWidth-1:0] row_t;

  function automatic bank_t queue_bank(queue_t queue);
    return queue[BankWidth-1:0];
  endfunction

  function automatic row_t queue_row(queue_t queue);
    return row_t'(queue >> BankWidth);
  endfunction

  // ---------------------------------------------------------------------------
  // Counter word: the five partial counts of one queue and lane
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    restarted;
    logic [CntPktWidth-1:0]  ecn_pkts;
    logic [CntByteWidth-1:0] drop_bytes;
    logic [CntPktWidth-1:0]  drop_pkts;
    logic [CntByteWidth-1:0] enq_bytes;
    logic [CntPktWidth-1:0]  enq_pkts;
  } cnt_word_t;

  localparam int unsigned WordWidth = $bits(cnt_word_t);
  localparam int unsigned ParityWidth = ctm_secded_pkg::parity_width(WordWidth);
  localparam int unsigned CodeWidth = WordWidth + ParityWidth + 1;

  typedef logic [CodeWidth-1:0] code_t;

  // ---------------------------------------------------------------------------
  // Lane operation
  // ---------------------------------------------------------------------------
  // An admission update reads, adds and writes back. A software read reads and
  // reports. A software clear writes zero without a read. A software access to
  // the queue of the same clock's update rides on the update.
  typedef struct packed {
    logic   valid;
    queue_t queue;
    logic   read_ram;
    logic   clear;
    logic   write;
    logic   report;
    logic   admitted;
    logic   dropped;
    logic   marked;
    len_t   length;
  } cnt_op_t;

  // Written word kept for forwarding until the RAM returns it
  typedef struct packed {
    logic      valid;
    queue_t    queue;
    cnt_word_t word;
  } cnt_fwd_t;

  function automatic logic is_counter_table(tab_id_e table_id);
    return (table_id >= TabCntEnqPkts) && (table_id <= TabCntEcnPkts);
  endfunction

  // One counter of a word, zero-extended to the widest counter
  function automatic logic [MaxCntWidth-1:0] word_field(cnt_word_t word, tab_id_e table_id);
    case (table_id)
      TabCntEnqPkts:   return MaxCntWidth'(word.enq_pkts);
      TabCntEnqBytes:  return word.enq_bytes;
      TabCntDropPkts:  return MaxCntWidth'(word.drop_pkts);
      TabCntDropBytes: return word.drop_bytes;
      TabCntEcnPkts:   return MaxCntWidth'(word.ecn_pkts);
      default:         return '0;
    endcase
  endfunction

  // Counter width of a table, for the wrap of the lane sum
  function automatic logic [MaxCntWidth-1:0] field_mask(tab_id_e table_id);
    case (table_id)
      TabCntEnqBytes, TabCntDropBytes:              return {MaxCntWidth{1'b1}};
      TabCntEnqPkts, TabCntDropPkts, TabCntEcnPkts: return MaxCntWidth'({CntPktWidth{1'b1}});
      default:                                      return '0;
    endcase
  endfunction

endpackage
