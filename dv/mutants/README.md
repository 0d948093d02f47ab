# RTL mutants

`mutants.tsv` holds the deliberate one-line RTL faults that `make mutants` runs. Each row gives the unit, whether the line is control or data logic, the file and line, the operator, the test that must catch the fault, the old and the new text, a waiver reason or `-`, and where the row last moved from or `-`. The faults are test bugs. They are applied only to copies of the repository in the build folder and never to these sources.

`scripts/mutants.py` draws the rows, keeps them on their lines and runs them.

```
scripts/mutants.py run                          # what make mutants runs, every row
scripts/mutants.py run m05 m14                  # some rows only
scripts/mutants.py repoint                      # follow moved lines after an RTL change
scripts/mutants.py draw                         # add rows from every unit file until there are 30
scripts/mutants.py draw --count 2               # add two rows
scripts/mutants.py draw --count 4 --files rtl/fhd_rupd_walk.sv:300-420 rtl/fhd_trie_level.sv
scripts/mutants.py base unit/rupd               # build one bench unchanged with coverage, as CI does
```

## Running

A run copies the tracked files into `build/mutants/<id>/src`, applies the row at its recorded line and builds the row's bench there. Each bench is first built unchanged, and every unchanged test of the table is run on it and must pass. A mutant build starts from a copy of the unchanged build and recompiles only the C++ files whose text its fault changes. All of these builds go through the script's Verilator wrapper, so their precompiled headers, compiler flags and C++ files agree. A fault that changes the model's variables rebuilds the precompiled header and every file behind it, so such a row takes as long as a build from scratch.

A row is killed when its test fails through a check of the testbench, an assertion or the testbench's cycle watchdog. The test is stopped at the first failure message (a `FAIL` or `ERROR` line, or a Verilator `%Error` or `%Fatal`), and its output is line-buffered through `stdbuf` for this. Unchanged tests always run to their end. A build error, a wall-clock time-out (`--timeout`, 1,800 s by default) or an exit with no failure message is not a kill. The run fails when any of these holds:

- an unchanged bench does not build or its test fails
- a row's text is not at its recorded line, or its copy does not build
- a row survives, times out or fails unchecked, and is not waived
- the table has fewer than 30 rows, its rows are not half in control logic, or more than two are waived

Rows run `JOBS / 2` at once (`make mutants JOBS=8` runs four), each with two build threads. The unchanged benches build first, each with as many threads as rows run at once.

CI builds the route update bench once, with coverage collection, through `scripts/mutants.py base unit/rupd`. The suite, its coverage rerun and `make mutants MUTANT_ARGS=--reuse=unit/rupd` all wait for that build and use it. The route update rows are then built with coverage collection too, so that they still recompile only what their fault changes.

## Following the RTL

A row applies only at its recorded line, and only while that line holds its old text. After a change to the RTL, run `scripts/mutants.py repoint`, look at the diff of the table and commit it. Repoint moves every row whose line no longer holds its text to the line that does. Where the text occurs more than once, it takes the occurrence nearest the recorded line (the later one of two at the same distance) and lists the occurrences in the row. A row whose text no longer occurs in its file leaves the table with a note in the header.

Note that repeated text can stay at the recorded line while the statement that was drawn moves away. Row m23 is such a case: its line 76 came to hold the same assignment in the branch above, and the row was moved by hand to line 79, where the drawn statement stands. Compare the context of moved rows with the draw before you commit.

## Changing the table

The table is committed before any run of its new rows. A row leaves the table only when its line is gone or its own fault does not compile. A row whose fault does not compile is taken out by hand, with the compiler's message in the header note.

Later draws only add rows. Each draw takes a seed that no earlier draw used, by default the next number after the last one in the header, and records it there. The script lists every line of the unit files that an operator can change, leaves out the text of live rows and any text that occurs more than once in its file, and draws with `shuf` from a stream seeded by the seed. It splits the count so that the table comes as close to half control as it can, and picks each row's operator from the fixed list below with the same seed. `--files` limits a draw to some files, or to line ranges of them.

| Operator | Fault |
| --- | --- |
| invert condition | an `if` condition is negated, or a leading `!` is removed |
| swap ?: arms | the two arms of a conditional expression are exchanged |
| change comparison | the first comparison changes (`==` and `!=` swap, `<` becomes `<=`, and so on) |
| constant plus one | the first constant of the right-hand side is increased by one |
| index plus one | the first plain index of the right-hand side is increased by one |
| drop a && or \|\| term | the last term of a chain of `&&` or `\|\|` is removed |
| flip a constant | a right-hand side of `'0`, `'1`, `1'b0` or `1'b1` is inverted |
| stick enable | an enable, valid, request or similar signal is tied to `1'b1` |
