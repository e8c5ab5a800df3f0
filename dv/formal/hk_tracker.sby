# ============================================================================
# hk_tracker.sby  Tracker and Retry proofs at the reduced sizes
# ============================================================================
# HK_FORMAL_SMALL builds 4 agents and 4 trackers, one of them a recall
# tracker. The LP64 sharer helpers of the package index past the 4-bit sharer
# field of that build, which slang reports as out of range although the
# trackers never call them, so those two checks are turned off.
#
# Every task is a proof for every depth. The k-induction tasks carry their
# strengthening invariants as assertions, and all but grant_order take the
# allocation properties of the alloc task as given. The issue tasks take
# hk_tracker_issue alone, and the head task takes the issue bound as given
# and proves the obligations it rests on. The queue tasks take
# hk_tracker_recall alone. The pass and round tasks bound the time from a gift
# to the decision of the pass that takes it, and the round task also bounds
# the life of a busy reserved tracker. The round task takes the properties of
# the count, order, pass and prompt tasks as given, and the wait task those of
# the order and round tasks, which is sound because those tasks prove them for
# every depth under the same or fewer assumptions. The wake task takes nothing
# as given.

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

[options]
timeout 480
mode prove
grant_wait: depth 2
grant_order: depth 2
order: depth 2
head: depth 2

[engines]
alloc: abc pdr
grant_wait: smtbmc bitwuzla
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

[script]
alloc: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_ALLOC -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
grant_wait: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_GRANT_WAIT -D FV_GRANT_QUEUE -D FV_ALLOC_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
grant_order: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_GRANT_ORDER -D FV_GRANT_QUEUE -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
order: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_ORDER -D FV_LIST_INV -D FV_ALLOC_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
head: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_HEAD -D FV_LIST_INV -D FV_ALLOC_GIVEN -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_issue_env.sv hk_tracker_fv.sv --top hk_tracker_fv
issue: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -f rtl/hk.f hk_tracker_issue_env.sv hk_tracker_issue_fv.sv --top hk_tracker_issue_fv
issue_pass: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_ISSUE_PASS -f rtl/hk.f hk_tracker_issue_env.sv hk_tracker_issue_fv.sv --top hk_tracker_issue_fv
alloc: prep -top hk_tracker_fv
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
