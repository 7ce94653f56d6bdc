#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run one top-level test
# =============================================================================
#
# Usage: dv/top/run.sh <S|D|P|L> <test> [seed] [plusargs...]
#
# S and D build ctm_top_s and ctm_top_d. P builds ctm_top_d with the reduced
# sizes of the place-and-route configuration (1,024 queues, 16K nodes). L
# builds the testbench around its own behavioral loopback (ctm_tb_loop) with
# build D sizes, which checks the models and the scoreboard without the design.
# The build goes to $BUILD_TOP/<build> (default build_top in the repository
# root). Every test ends with one line, TEST PASSED <name> or TEST FAILED
# <name>: reason.
#
# Tests:
#   smoke          fifteen sizes from 1 to 9,216 bytes on every port
#   uc1_64         line rate on all four ports, 64-byte frames
#   spread_64      the same, each packet to one of 4,096 queues per port
#   audit_traffic  back-to-back audits under traffic, nothing returned
#   stack_rebuild  a lost on-chip free stack rebuilt by an audit under traffic
#   uc1_65         the same with 65-byte frames
#   uc1_257        the same with 257-byte frames
#   uc1_1500       the same with 1,500-byte frames
#   uc1_9216       the same with 9,216-byte frames
#   uc1_mix        the same with the five sizes mixed
#   backpressure   egress stalls, port credits and memory stalls
#   err_eop        errored ingress packets between good ones on one queue
#   reset          reset under traffic, Id read in the first clock after it
#   node_boundary  packets ending exactly on a node boundary
#   jumbo          9,216-byte frames into empty queues, five nodes each
#   slverr         one read SLVERR on the first beat of a burst, one packet
#                  with error EOP (build D)
#   slverr_burst   SLVERR on every beat of a burst over several 64-byte packets,
#                  each of them with error EOP (build D)
#   stall          fifteen channels stalled under traffic (build D)
#   pause          two egress classes paused by pfc_pause_i, then released
#   admission      dynamic threshold drops on a paused queue
#   trickle        one queue, mixed sizes arriving while the head is cached
#   pipe_stall     pipe 0 sink stopped while pipe 1 runs at line rate
#   node_exhaustion every node held by paused queues beside line-rate ports
#   bank_collide   line rate to queues sharing per-queue state banks
#   port_isolation port 0 short of credits while port 1 runs at line rate
#   audit          audits started by register and periodically under traffic
#   uc2_incast     3-to-1 incast of two lossless and two lossy classes
#   xoff_mid_packet XOFF within a jumbo frame, which the source finishes
#   top_headroom_xoff           DR-6, first headroom charge raises XOFF
#   top_headroom_release_order  R2-3, one queue's reserve release keeps the
#                               other's headroom
#   top_pause_late_bytes        R2-5, bytes of a class after its pause rises
#   top_lossless_many_queues    R2-6, fresh lossless queues at the node reserve
#   ecn_rate       ECN marks against the depth ramp and the ingress LFSRs
#   lost_events    lossless drops on both pipes in consecutive clocks, every
#                  one logged or counted in LostEvents
#   port_flush     a flush of an idle port between two batches of traffic
#   fair_share     two equal-weight queues of 65 and 128-byte packets, byte shares
#   weights        class weights 1, 4 and 16 on one port, byte shares
#   shaper         class shapers at 1 and 25 Gb/s and a port shaper at 99 Gb/s
#   shadow         a shaper write held in its shadow copy until Commit
#   counters       per-queue counters after drops and marks on both pipes
#   ecc1_<ram>     one bit flipped in every row of one RAM kind (link, tail,
#                  epoch, head, bitmap, stack, sched, adm, stage, bank)
#   link_double    two bits flipped in a link word: quarantine, flush, audit
#   quar_commits   the same found by the audit walk with commits outstanding
#   flush_reads    port flush of a shaped port with reads in flight
#   audit_flush    audit held behind a port flush, and a flush behind an audit
#   scrub_race     back-to-back scrub with every link word flipped
#   scrub_round    round length in clocks with the block idle and Scrub 0
#   bitmap_double  two bits flipped in a free-bitmap word under traffic, then
#                  one audit repairs it and restores FreeNodes
#   bitmap_double_late  the same word flipped after an audit has started, so
#                       only the next audit repairs it
#   quar_seven     double-bit link errors in seven queues against a table of
#                  six, the waiting queue flushed after a release
#   scrub_enq_stall  Scrub 0 from reset beside line-rate enqueues, held in
#                    build D by stalled memory channels
#   sched_lost_events  every scheduler row flipped under 64-byte line rate,
#                      events lost beyond the pipe queues
#   scrub_fresh_bitmap  two bits flipped in a free-bitmap word of nodes never
#                       taken, scrub rounds at Scrub 0 under traffic, then the
#                       audit that repairs the word
#   stack_rate_64  one-frame queues of six channels drained at 64-byte line
#                  rate past their on-chip free stacks, against the rate on
#                  chip (build D)
#   rebuild_stray_mark  free stacks of four channels lost in each round while
#                       an audit walks short queues, whose marked nodes are
#                       then freed into the lost channels during the rebuild
#   dwrr_correction_left   a correction returned after its queue left the
#                          round, seen in the queue's first turn on rejoining
#   dwrr_correction_idle   the same for a queue that stays idle before it
#                          rejoins
#   dwrr_turn_order        dwrr_correction_left, and every run of the other
#                          queue between two runs of A holds a whole turn
#   commit_adm_midtraffic  admission settings committed between decisions
#   commit_sch_midtraffic  class weights committed during service
#   shaper_many_queues     a 1 Gb/s class shaper over eight queues of
#                          64-byte frames
#   backlog_events_32      backlog events of pipe 0 held behind operations
#                          in flight, with traffic flowing and with the
#                          executor held by an audit walk
#   shaper_port_beside_backlog  port 0 shaped to 45 Gb/s while port 1 of its
#                               pipe stays backlogged
#   shaper_step            a 1 Gb/s class shaper over one queue of 1,500-byte
#                          frames with a 4,500-byte quantum, every window of
#                          10^6 clocks that starts in a 30,000-clock span
#   shaper_step_queues     the same over four queues
#   pipe_order             both ingress pipes to one queue, last beats of over
#                          112 bytes -3 to +3 clocks apart, queue order by the
#                          clock of each last beat
#   pipe_order_queues      the same over four queues
#   write_err_many         every write burst of 36 packets of 2,000 bytes fails,
#                          each with error EOP and one code 6 (build D)
#   write_err_paused       the same with their class paused at egress while the
#                          other classes flow (build D)
#   mac_credit     300 64-byte frames over four queues of port 0 with a 64-byte
#                  quantum and PortCredit 50, credits returned by a MAC model
#                  as its buffer drains, every frame within a time bound and
#                  the buffer never over 64 x PortCredit + 133,376 bytes
#   rd_stray_ar    an R beat on the ID of an AR the memory holds back, on four
#                  channels under traffic, each dropped and logged as code 14
#                  with its channel (build D)
#
# The ecc1 tests take +ecc_stride=N to flip one row in N. scrub_race takes
# +no_flip to scrub a block without injected errors, and shaper,
# shaper_many_queues and shaper_port_beside_backlog take +short for a window
# of 10^5 clocks instead of 10^6.
# The shaper_step tests take +short as well, though one service is 14 % of a
# 10^5-clock window, and +step_quantum=N and +step_frame=N to change the
# quantum and the frame length.
# The dwrr tests take +op_trace, which prints the operations and responses of
# both queues and the egress order of their port.
#
# Build L also takes +loop_fault=N, which breaks its loopback on purpose
# (1 data bit, 2 lost packet, 3 long burst, 4 buffer reuse) and must fail.
#
# node_exhaustion takes +exh_queues=N to flood only N queues, which leaves
# nodes free and skips the node checks, for comparison, and +exh_line_bytes=N
# for the frame length of the line-rate ports (64 by default).
#
# Every test takes +layout_trace, which prints the node and slot of each
# buffer of a packet once it is wholly written.
#
# spread_64 takes +one_class=N to send every port's frames to the queues of
# class N only.
#
# uc2_incast runs 30,000 clocks of traffic, 100,000 with +long. In build D it
# and lost_events first fill their queues with 64-byte frames to a little
# below the shared limit, which build D's pool puts near 16,300 buffers, and
# uc2_incast pauses the two filled classes at egress for the first half.
#
# The uc1 tests run 10,000 clocks of traffic over eight queues per port, or
# +uc1_queues=N queues. +long runs 100,000 clocks. +perf_check fails a port
# whose last packet leaves more than 1,000 clocks after the sources stop, or
# that carries less than 100 x (1 - 1,000 / window) Gb/s on the wire, where
# Gb/s = (bytes + 20 x packets) x 8 / (clocks x 2.604 ns).
#
# +rd_stats prints read path and memory channel statistics over the rate
# window of the uc1 tests and over both phases of port_isolation.
#
# mac_credit takes +mac_credits=N for PortCredit, +mac_drain=N for the MAC's
# bytes per clock (40 by default) and +mac_mix for lengths of 64 to 300 bytes.
#
# port_isolation takes +iso_queues1=N (port 1 spread over N queues, default 1),
# +iso_credits1=N (port 1 PortCredit, default 256) and +iso_credits0=0 (port 0
# without credits, a control run in which only the rates mean anything).

set -euo pipefail

build=${1:?usage: run.sh <S|D|P|L> <test> [seed] [plusargs...]}
test=${2:?usage: run.sh <S|D|P|L> <test> [seed] [plusargs...]}
seed=${3:-1}
shift $(( $# < 3 ? $# : 3 ))

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${BUILD_TOP:-$root/build_top}/$build
dv=$root/dv/top

# CTM_COVERAGE=1 builds with line and user coverage into <build>-cov. Cold
# code is compiled at -O0 there, because gcc -O1 takes over twenty minutes on
# the coverage set-up function of the top level.
optimize=(-CFLAGS -O1)
if [[ -n ${CTM_COVERAGE:-} ]]; then
  out=$out-cov
  optimize=(--coverage-line --coverage-user -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1
            -MAKEFLAGS OPT_SLOW=-O0)
fi

case $build in
  S) sources=(-F "$root/rtl/ctm_s.f" "$dv/ctm_tb_nodes.sv") define=TOP_S ;;
  D) sources=(-F "$root/rtl/ctm_d.f" "$dv/ctm_tb_nodes.sv") define=TOP_D ;;
  P) sources=(-F "$root/rtl/ctm_pnr.f" "$dv/ctm_tb_nodes.sv" -DTOP_PNR) define=TOP_D ;;
  L) sources=("$root/rtl/pkg/ctm_cfg_pkg_d.sv" "$root/rtl/pkg/ctm_pkg.sv" "$dv/ctm_tb_loop.sv")
     define=TOP_LOOP ;;
  *) echo "unknown build $build" >&2; exit 2 ;;
esac

# Rebuild when any source is newer than the binary
mkdir -p "$out"
if [[ ! -x $out/sim ]] || [[ -n $(find "$root/rtl" "$dv" -newer "$out/sim" -name '*.sv*' -print -quit) ]] \
   || [[ -n $(find "$root/rtl" -newer "$out/sim" -name '*.f' -print -quit) ]]; then
  verilator --binary --timing --assert -j "${JOBS:-$(nproc)}" -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --timescale 1ps/1ps -O2 "${optimize[@]}" \
    -I"$root/rtl/common" -I"$dv" "$root/lint/verilator.vlt" -D$define \
    --top-module tb_top --Mdir "$out" -o sim \
    "${sources[@]}" "$dv/ctm_tb_pkg.sv" "$dv/ctm_tb_src.sv" "$dv/ctm_tb_sink.sv" \
    "$dv/ctm_tb_mac.sv" "$dv/ctm_tb_axi_mem.sv" "$dv/ctm_tb_axi_check.sv" "$dv/tb_top.sv" \
    > "$out/build.log" 2>&1 || { tail -40 "$out/build.log"; exit 1; }
fi
[[ -n ${CTM_BUILD_ONLY:-} ]] && exit 0

"$out/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" +test="$test" "$@"
