# ============================================================================
# hk_tracker.sby  Tracker and Retry proofs at the reduced sizes
# ============================================================================
# HK_FORMAL_SMALL builds 4 agents and 4 trackers, one of them a recall
# tracker. The LP64 sharer helpers of the package index past the 4-bit sharer
# field of that build, which slang reports as out of range although the
# trackers never call them, so those two checks are turned off.
#
# The alloc, grant and part tasks but part_credit are bounded: each checks its
# properties to the depth given below from reset, because the class
# partition's counts and queues made them too large for a proof for every
# depth within the time limit. part_cover is a cover task. Every other task is
# a proof for every depth, and the k-induction tasks carry their
# strengthening invariants as assertions. The order and head tasks take the
# allocation properties of the alloc task as given, which now hold only to
# its depth. The issue tasks take hk_tracker_issue alone, and the head task takes
# the issue bound as given and proves the obligations it rests on. The queue
# tasks take hk_tracker_recall alone. The pass and round tasks bound the time from a gift
# to the decision of the pass that takes it, and the round task also bounds
# the life of a busy reserved tracker. The round task takes the properties of
# the count, order, pass and prompt tasks as given, and the wait task those of
# the order and round tasks, which is sound because those tasks prove them for
# every depth under the same or fewer assumptions. The wake task takes nothing
# as given.
#
# The part tasks check the rules of the class partition, two classes here,
# against counts rebuilt from the tracker entries and the port events. The
# QoS registers start at their reset values and take any write the register
# block accepts, in any cycle. Agents may send a credited request of any
# class, with or without a grant. The pipeline decides nothing and any valid
# tracker may be released in any cycle, which covers every release order of
# the wait lists. The I/O unit's per-class wait flags are free, but an offered
# operation's class always shows a wait. These tasks take nothing as given,
# and the cover task shows that grants of both classes, kept grants, I/O
# allocations beside a reserve, a grant given up by a wrong-class request and
# a grant held back for a waiting I/O operation whose offer is not up are all
# reached.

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
alloc: mode bmc
grant_wait: mode bmc
grant_order: mode bmc
part_limit: mode bmc
part_counts: mode bmc
part_grant: mode bmc
part_order: mode bmc
part_wait: mode bmc
part_io: mode bmc
part_cover: mode cover
alloc: depth 12
grant_wait: depth 10
grant_order: depth 10
order: depth 2
head: depth 2
part_limit: depth 10
part_counts: depth 10
part_grant: depth 7
part_order: depth 8
part_wait: depth 8
part_io: depth 7
part_cover: depth 16

[engines]
alloc: abc bmc3
grant_wait: abc bmc3
grant_order: abc bmc3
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
part_limit: abc bmc3
part_counts: abc bmc3
part_grant: abc bmc3
part_order: abc bmc3
part_credit: abc pdr
part_wait: abc bmc3
part_io: abc bmc3
part_cover: smtbmc yices

[script]
alloc: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_ALLOC -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
grant_wait: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_GRANT_WAIT -D FV_ALLOC_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
grant_order: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_GRANT_ORDER -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
order: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_ORDER -D FV_LIST_INV -D FV_ALLOC_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
head: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_HEAD -D FV_LIST_INV -D FV_ALLOC_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
issue: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -f rtl/hk.f hk_tracker_issue_env.sv hk_tracker_issue_fv.sv --top hk_tracker_issue_fv
issue_pass: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_ISSUE_PASS -f rtl/hk.f hk_tracker_issue_env.sv hk_tracker_issue_fv.sv --top hk_tracker_issue_fv
part_limit: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_LIMIT -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
part_counts: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_COUNTS -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
part_grant: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_GRANT -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
part_order: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_ORDER -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
part_credit: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_CREDIT -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
part_wait: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_WAIT -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
part_io: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_PART -D FV_PART_IO -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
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
