# Mutants

The rows of `mutants.tsv` are deliberate test bugs: one-line faults planted in a copy of the
repository to show that the named test catches them. They are never applied to the product.

`draw.py N` draws N lines of `rtl/` with `shuf`, half from control logic and half from data logic,
and picks each line's fault from the fixed operator list in the script. The table was committed
before any run. Later draws only add rows, and a row leaves the table only when it does not build
or its line is gone.

`run.py` copies the repository into `build/mutants/<id>`, applies one row, builds the test's
binary (a build error is not a kill) and runs the test. A failing test kills the mutant; a
wall-clock time-out does not. Rows run in CI once they are listed in `joined.txt`, which happens in
the landing where the unit's own tests first pass. A survivor fails the target unless it is listed
in `waived.txt` with its reason (at most two).

A survivor that no test can catch is proved equivalent with `prove.py` and listed in
`equivalent.txt`. Without options it runs eqy, which compares the two netlists register by
register. `--identical` compares the elaborated netlists. `--sequential` also runs eqy, with
another configuration: each side takes one cycle of reset in Yosys, whose register values become
its initial state, and only the ports are matched, so the partitions hold the registers of both
sides. The `sby` strategy then proves each partition with abc pdr, from that state and for every
later input sequence, `rst_n` included. This covers a register that differs from the design's
only in states that no sequence from reset reaches, which the register matching of the default
configuration reports as a difference. The configuration is written to
`build/mutants/eqy/<id>/sequential.eqy`.

The sequential proof of M35 takes about 11 s, with all nine partitions of `rvm_maint` proved.
Run the same way, the killed rows M31 and M34 of the same unit fail in the partition of
`errors`, M31 at step 2.

Rows that left the table:

| row | reason |
|---|---|
| M27 | its line is gone: the scope engine's completion arbiter, which it mutated, was replaced by the fence completion mask |
| M02 | its line is gone: the replay queue's wake-up condition gained the terms for a replay leaving and an atomic leaving its line window |
| M04 | its line is gone: the write-back buffer's release on the final response also checks that the entry is not held for a system-shared atomic |
| M24 | its line is gone: the crossbar allocator's second pass was rewritten to run beside the first |
| M09 | its line is gone: the L1 pass now carries the line request as one field, so the sector mask is read as `h_pass.req.sectors` |
| M01 | its line is gone: the write-back buffer's acknowledgment search now takes a mask of the waiting entries, so the state compare is an assignment to `ack_waiting` |
| M10 | its line is gone: the crossbar queue's pop was rewritten for the registered grant |
| M28 | its line is gone: the request decision moved to `rvm_l2_decide_request` and sets its outcome as a field of the decision struct (`decision.mshr_cmd_write`) |
