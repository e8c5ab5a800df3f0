# ============================================================================
# hk_tracker.sby  Tracker and Retry proofs at the reduced sizes
# ============================================================================
# HK_FORMAL_SMALL builds 4 agents and 4 trackers, one of them a recall
# tracker. The LP64 sharer helpers of the package index past the 4-bit sharer
# field of that build, which slang reports as out of range although the
# trackers never call them, so those two checks are turned off.
#
# Every task but grant_wait and part_cover is a proof for every depth, and
# the k-induction tasks carry their strengthening invariants as assertions.
# The alloc task proves the allocation properties together with invariants on
# the trackers, the I/O keeps and the registered permissions, and the
# grant_wait, order and head tasks take all of these as given. The grant_order
# task proves the grant order with the grant queue invariants. The issue tasks
# take hk_tracker_issue alone, and the head task takes the issue bound as
# given and proves the obligations it rests on. The queue tasks take
# hk_tracker_recall alone. The pass and round tasks bound the time from a gift
# to the decision of the pass that takes it, and the round task also bounds
# the life of a busy reserved tracker. The round task takes the properties of
# the count, order, pass and prompt tasks as given, and the wait task those of
# the order and round tasks. Each of these is sound because the task that
# proves a property does so for every depth under the same or fewer
# assumptions. The wake task takes nothing as given.
#
# grant_wait is a bounded check from reset to depth 32. Its count must pass 20
# counted cycles, which start only once a Retry is queued with a class
# eligible, at step 6 at the earliest, so the bound can first fail at step 26.
# The design fails this task at step 27: while the I/O unit holds the turn,
# its operation is kept off the request port by request pulses and by offers
# withdrawn as the permissions change, and the grant queue's head waits.
# It writes no trace, because replaying the counterexample took longer than
# the task's time limit beside the simulations.
#
# The part tasks check the rules of the class partition, two classes here,
# against counts rebuilt from the tracker entries and the port events. The
# QoS registers start at their reset values and take any write the register
# block accepts, in any cycle. Agents may send a credited request of any
# class, with or without a grant. The pipeline decides nothing and any valid
# tracker may be released in any cycle, which covers every release order of
# the wait lists. The I/O unit's per-class wait flags are free, but an offered
# operation's class always shows a wait. The part_counts task proves the
# partition invariants: the counts and permissions equal the recount, the
# grant queue holds the reference queues merged by age, the unspent grants
# equal the reference's, and the response queue, the I/O turn and the open
# requests of each agent match their references. The other part tasks take
# these as given. The cover task shows that grants of both classes, kept
# grants, I/O allocations beside a reserve, a grant given up by a wrong-class
# request and a grant held back for a waiting I/O operation whose offer is
# not up are all reached.

[tasks]
alloc
grant_wait
grant_order
order
head
issue
issue_pass
queue_order
queue_prompt
queue_pass
queue_count
queue_round
queue_wait
queue_wake
part_limit
part_counts
part_grant
part_order
part_credit
part_wait
part_io
part_cover

[options]
timeout 480
mode prove
grant_wait: aigsmt bitwuzla
issue: aigsmt bitwuzla
issue_pass: aigsmt bitwuzla
queue_order: aigsmt bitwuzla
queue_prompt: aigsmt bitwuzla
queue_pass: aigsmt bitwuzla
queue_count: aigsmt bitwuzla
queue_round: aigsmt bitwuzla
queue_wait: aigsmt bitwuzla
queue_wake: aigsmt bitwuzla
alloc: depth 2
grant_wait: mode bmc
grant_wait: depth 32
grant_wait: vcd off
grant_order: depth 2
order: depth 2
head: depth 2
part_limit: depth 2
part_counts: depth 2
part_grant: depth 2
part_order: depth 2
part_credit: depth 2
part_wait: depth 2
part_io: depth 2
part_cover: mode cover
part_cover: depth 16

[engines]
alloc: smtbmc bitwuzla
grant_wait: abc bmc3
grant_order: smtbmc bitwuzla
order: smtbmc yices
head: smtbmc yices
issue: abc pdr
issue_pass: abc pdr
queue_order: abc pdr
queue_prompt: abc pdr
queue_pass: abc pdr
queue_count: abc pdr
queue_round: abc pdr
queue_wait: abc pdr
queue_wake: abc pdr
part_limit: smtbmc bitwuzla
part_counts: smtbmc bitwuzla
part_grant: smtbmc bitwuzla
part_order: smtbmc bitwuzla
part_credit: smtbmc bitwuzla
part_wait: smtbmc bitwuzla
part_io: smtbmc bitwuzla
part_cover: smtbmc yices

[script]
alloc: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_ALLOC -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
grant_wait: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_GRANT_WAIT -D FV_ALLOC_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
grant_order: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_GRANT_ORDER -D FV_GRANT_QUEUE -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
order: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_ORDER -D FV_LIST_INV -D FV_ALLOC_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
head: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_HEAD -D FV_LIST_INV -D FV_ALLOC_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
issue: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -f rtl/hk.f hk_tracker_issue_env.sv hk_tracker_issue_fv.sv --top hk_tracker_issue_fv
issue_pass: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_ISSUE_PASS -f rtl/hk.f hk_tracker_issue_env.sv hk_tracker_issue_fv.sv --top hk_tracker_issue_fv
part_limit: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_LIMIT -D FV_PART_INV_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
part_counts: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_COUNTS -D FV_PART_INV -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
part_grant: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_GRANT -D FV_PART_INV_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
part_order: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_ORDER -D FV_PART_INV_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
part_credit: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_CREDIT -D FV_PART_INV_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
part_wait: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_WAIT -D FV_PART_INV_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
part_io: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_IO -D FV_PART_INV_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
alloc: prep -top hk_tracker_fv
part_cover: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_COVER -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
part_limit: prep -top hk_tracker_fv
part_counts: prep -top hk_tracker_fv
part_grant: prep -top hk_tracker_fv
part_order: prep -top hk_tracker_fv
part_credit: prep -top hk_tracker_fv
part_wait: prep -top hk_tracker_fv
part_io: prep -top hk_tracker_fv
part_cover: prep -top hk_tracker_fv
grant_wait: prep -top hk_tracker_fv
grant_order: prep -top hk_tracker_fv
order: prep -top hk_tracker_fv
head: prep -top hk_tracker_fv
queue_order: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_QUEUE_ORDER -f rtl/hk.f hk_tracker_recall_fv.sv --top hk_tracker_recall_fv
queue_prompt: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_QUEUE_PROMPT -f rtl/hk.f hk_tracker_recall_fv.sv --top hk_tracker_recall_fv
queue_pass: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_QUEUE_PASS -D FV_PASS_DUE -f rtl/hk.f hk_tracker_recall_fv.sv --top hk_tracker_recall_fv
queue_count: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_QUEUE_COUNT -f rtl/hk.f hk_tracker_recall_fv.sv --top hk_tracker_recall_fv
queue_round: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_QUEUE_ROUND -D FV_COUNT_GIVEN -D FV_ORDER_GIVEN -D FV_PASS_GIVEN -D FV_PROMPT_GIVEN -D FV_PASS_DUE -D FV_BUSY_DUE -f rtl/hk.f hk_tracker_recall_fv.sv --top hk_tracker_recall_fv
queue_wait: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_QUEUE_WAIT -D FV_ROUND_GIVEN -D FV_ORDER_GIVEN -f rtl/hk.f hk_tracker_recall_fv.sv --top hk_tracker_recall_fv
queue_wake: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_QUEUE_WAKE -f rtl/hk.f hk_tracker_recall_fv.sv --top hk_tracker_recall_fv
issue: prep -top hk_tracker_issue_fv
issue_pass: prep -top hk_tracker_issue_fv
queue_order: prep -top hk_tracker_recall_fv
queue_prompt: prep -top hk_tracker_recall_fv
queue_pass: prep -top hk_tracker_recall_fv
queue_count: prep -top hk_tracker_recall_fv
queue_round: prep -top hk_tracker_recall_fv
queue_wait: prep -top hk_tracker_recall_fv
queue_wake: prep -top hk_tracker_recall_fv

[files]
rtl rtl
hk_tracker_fv.sv dv/formal/hk_tracker_fv.sv
hk_tracker_issue_env.sv dv/formal/hk_tracker_issue_env.sv
hk_tracker_issue_fv.sv dv/formal/hk_tracker_issue_fv.sv
hk_tracker_recall_fv.sv dv/formal/hk_tracker_recall_fv.sv
