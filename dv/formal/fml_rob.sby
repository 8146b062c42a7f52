[tasks]
counters
skid
credits
table
released
bag_queue
slot_bag
slot_rows
slot_order
slot_first
slot_pending
slot_later
slot_queued
slot_alloc
slot_queue
slot_queue_rows
fetch
fetch_data
pipeline
age
records
records_found
records_once
check

[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

# Each task proves the assertions under one comment title of the harness's
# invariants, or the checker's, and assumes all others one cycle earlier, so
# the tasks together are one induction over all of them. The model is read
# from FML_ROB_MODEL when fml_rob_tasks.sh has built it once for all tasks.
[script]
--pycode-begin--
import os
import re
output("read_rtlil fml_rob_model.il" if os.environ.get("FML_ROB_MODEL") else "script fml_rob_model.ys")

# Assertion groups by comment title, one task each
groups = {
    "Generator, checker, issuer and row table": "counters",
    "Row requests in the skid buffer": "skid",
    "Allocation message and entry credits": "credits",
    "Entries in use hold their row. Entries of rows not yet inserted": "table",
    "Rows of a bag still to be released sit in entries not yet released": "released",
    "Bag queue": "bag_queue",
    "Bag, record and pieces": "slot_bag",
    "Bags inserted later hold at most three rows each": "slot_rows",
    "Rows of later bags follow the rows of this one": "slot_order",
    "First-row flag of the next fetch": "slot_first",
    "Pending rows lie between the tail and the end of the bag": "slot_pending",
    "Later bags have no pending row before the end of this one": "slot_later",
    "Queued rows sit in allocated entries": "slot_queued",
    "A set allocation flag means the next row is allocated": "slot_alloc",
    "Rows queued for release, oldest at the read index": "slot_queue",
    "Queued rows in request order, with their flags": "slot_queue_rows",
    "Row being fetched": "fetch",
    "Row-table word read for it": "fetch_data",
    "Release pipeline": "pipeline",
    "A bag whose last piece has left the window is a few bags old": "age",
    "Every record is a bag in one of the places above, once": "records",
    "Each record is found in the pipeline, a slot or the queue": "records_found",
    "No two records hold the same bag": "records_once",
}

# Check that every group and the checker have a task, because a group
# without one would only be assumed
sby_text = open("fml_rob.sby").read().split("[tasks]")[1].split("[")[0]
assert sorted(sby_text.split()) == sorted(list(groups.values()) + ["check"]), "task list"

# Find the lines of the assertions under each title
lines = open("fml_rob_top.sv").read().splitlines()
start = next(i for i, l in enumerate(lines) if "Invariants that make the induction close" in l)
end = next(i for i, l in enumerate(lines) if l.startswith("endmodule") and i > start)
title, prev_comment, found = None, False, {}
for number, line in enumerate(lines[start:end], start + 1):
    text = line.strip()
    comment = text.startswith("//")
    if comment and not prev_comment:
        title = text[2:].strip()
    prev_comment = comment
    if re.search(r"\bassert \(", text):
        assert title in groups, "assertion at line %d under unknown title %r" % (number, title)
        found.setdefault(groups[title], []).append(number)
assert sorted(found) == sorted(groups.values()), "a group has no assertion"

# Select the task's own assertions and every assertion of a group
if task is not None:
    mine = ["a:src=fml_rob_chk.sv:*"] if task == "check" else \
        ["a:src=fml_rob_top.sv:%d.*" % n for n in found[task]]
    lemma = ["a:src=fml_rob_top.sv:%d.*" % n for g in found.values() for n in g]
    output("select -set mine " + mine[0] + "".join(" %s %%u" % s for s in mine[1:]))
    output("select -set lemma " + lemma[0] + "".join(" %s %%u" % s for s in lemma[1:]))
--pycode-end--
select -assert-min 1 @mine
select -assert-none t:$check r:FLAVOR=assert %i @lemma %d a:src=fml_rob_chk.sv:* %d
select -set others t:$check r:FLAVOR=assert %i @mine %d
chformal -assert -delay 1 @others
chformal -assert2assume @others

[files]
fml_rob_model.ys
--pycode-begin--
import os
if os.environ.get("FML_ROB_MODEL"):
    output("fml_rob_model.il " + os.environ["FML_ROB_MODEL"])
--pycode-end--
../../rtl/fsh_fifo.sv
../../rtl/fsh_skid.sv
../../rtl/fsh_rr_arb.sv
../../rtl/fsh_ram_1r1w.sv
../../rtl/fsh_issue.sv
../../rtl/fsh_rob_rport.sv
../../rtl/fsh_rob_bagq.sv
../../rtl/fsh_rob_win.sv
../../rtl/fsh_rob.sv
fml_rd_mem.sv
fml_id_chk.sv
fml_rob_chk.sv
fml_reset.sv
fml_rob_top.sv

# Row table, data store and bag queue at 16, 64 and 8 entries
[file fsh_pkg.sv]
--pycode-begin--
import re
text = open("../../rtl/fsh_pkg.sv").read()
for name, value in (("ROB_ENTRIES", 16), ("ROB_PORT_BEATS", 64), ("ROB_BAG_QUEUE", 8)):
    text, count = re.subn(r"(localparam int %s = )\d+;" % name, r"\g<1>%d;" % value, text)
    assert count == 1, name
for line in text.splitlines():
    output(line)
--pycode-end--
