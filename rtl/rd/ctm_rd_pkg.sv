// =============================================================================
// ctm_rd_pkg.sv : read path sizes and internal records
// =============================================================================

package ctm_rd_pkg;

  import ctm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned ChanReadLimit = 16;
  localparam int unsigned ReadTagWidth = 4;
  localparam int unsigned ArQueueDepth = 16;
  localparam int unsigned DataRecDepth = 2;
  localparam int unsigned RecQueueDepth = 1024;
  localparam int unsigned RecSeqWidth = 12;
  localparam int unsigned LineQueueDepth = 3;
  localparam int unsigned BeatIndexWidth = 3;
  localparam int unsigned BurstBeatWidth = 6;
  localparam int unsigned InflightWidth = 10;
  localparam int unsigned BulkIssueLimit = ReadsInFlight - NumChannels * SlotsPerNode;
  localparam int unsigned OneIssueLimit = ReadsInFlight - SlotsPerNode;
  localparam int unsigned BurstRecordsMax = 3;
  localparam int unsigned BurstEnds = BurstRecordsMax - 1;
  localparam int unsigned BurstCountWidth = 2;
  localparam int unsigned ReadBurstHold = 48;
  localparam int unsigned HoldWidth = 6;
  localparam int unsigned OpenBurstsShared = 16;

  typedef logic [ReorderSlotWidth-1:0] rob_slot_t;
  typedef logic [BeatIndexWidth-1:0] beat_index_t;
  typedef logic [BurstBeatWidth-1:0] burst_beat_t;
  typedef logic [ReadTagWidth-1:0] read_tag_t;
  typedef logic [RecSeqWidth-1:0] rec_seq_t;
  typedef logic [BurstCountWidth-1:0] burst_count_t;

  // ---------------------------------------------------------------------------
  // Internal records
  // ---------------------------------------------------------------------------
  // Data record waiting for slot allocation
  typedef struct packed {
    node_t       node;
    slot_t       first_slot;
    slot_count_t slots;
    beats_t      last_beats;
    logic        whole;
    logic        free_node;
    queue_t      queue;
    rec_seq_t    seq;
  } rd_data_rec_t;

  // End of a record inside a shared burst, other than the last record
  typedef struct packed {
    logic        valid;
    slot_t       buffer;
    beat_index_t last_beat;
    rob_slot_t   next_slot;
  } rd_end_t;

  // One burst over consecutive buffers of a node, waiting in its channel
  typedef struct packed {
    rob_slot_t               slot;
    node_index_t             index;
    slot_t                   buffer;
    slot_count_t             buffers;
    beat_index_t             last_beat;
    rd_end_t [BurstEnds-1:0] ends;
  } rd_req_t;

  // Reorder slot of one buffer of a burst. A record that joined a burst keeps
  // the slot it was given, which need not follow the slot of the record before.
  function automatic rob_slot_t buffer_slot(rob_slot_t first, rd_end_t [BurstEnds-1:0] ends,
                                            slot_t buffer);
    rob_slot_t slot;
    slot = first + rob_slot_t'(buffer);
    for (int index = 0; index < BurstEnds; index++) begin
      if (ends[index].valid && (ends[index].buffer < buffer)) begin
        slot = ends[index].next_slot + rob_slot_t'(buffer) - rob_slot_t'(ends[index].buffer) -
               rob_slot_t'(1);
      end
    end
    return slot;
  endfunction

  // Slot descriptor for error reports
  typedef struct packed {
    queue_t queue;
    node_t  node;
  } rd_desc_t;

endpackage
