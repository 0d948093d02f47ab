# Coverage

`make coverage` measures line and branch coverage of the RTL and the test plan's cover points over the CI suite. It builds the top-level testbench once with Verilator's `--coverage-line` and `--coverage-user`, runs every unit testbench in `dv/unit/` and every top-level run in `dv/tests/tests.txt` once through `scripts/run_tests.sh`, merges the data with `verilator_coverage` and reports the result with `scripts/coverage_report.py`.

```
make coverage                    # all of it, data in build/coverage
make coverage COVERAGE_JOBS=2    # fewer parallel builds and runs
make test COVERAGE=1             # the suite alone, on the coverage builds, data in build/coverage
make coverage COVERAGE_SUITE=0   # the report alone, on the data of the run above
```

CI runs the last two, so that every test runs once and the same runs give both results. The report refuses to start when the suite run has not finished, and it fails as `make coverage` does when that run had a failing test.

Every Verilator build of the run, the unit testbenches included, goes through `dv/coverage/bin/verilator`. The wrapper adds the collection flags and the exclusion file, caps the C++ build jobs at `FHD_COVERAGE_JOBS`, and replaces the built binary with a launcher that gives every run its own data file in `FHD_COVERAGE_DIR`. The unit testbenches' Makefiles are used unchanged, so their RTL counts towards the same figures. Points are merged by source position, so a line is covered when any instance of its module in any run covers it.

## Pass rule

The target fails when any of these holds:

- a test fails (a run listed in `dv/tests/known_issues.txt` does not count as a failure, as in `make test`)
- line coverage of the RTL is under 90 percent
- branch coverage of the RTL is under 90 percent
- a cover point bin is missed, or a covergroup has no data
- an exclusion has no reason, a line exclusion no longer matches its source line, or the data cannot be read

The RTL is every file `rtl/*.sv`. The bound checkers in `rtl/chk/` and all testbench code are excluded. Line coverage counts Verilator's statement blocks and branch coverage counts the arms of every `if` and `case`. The per-file table, the totals and every missed bin are printed, and every uncovered RTL point is listed in `build/coverage/uncovered.txt`.

## Exclusions

Every exclusion is a `coverage_off` line in `dv/coverage/fhd_coverage.vlt`, with its reason in the comment above it. An exclusion of RTL lines names the file and line range and ends with `// starts:` and the text its first line starts with. The report applies the exclusions again to the merged data and fails when an excluded range no longer starts with that text, so an edit that moves the lines shows up at once and the line numbers must be updated.

## Cover points

The covergroups are sampled by monitors bound into the design (`dv/coverage/fhd_cov_bind.sv`). The port-level covergroups are declared in `dv/tb/fhd_tb_coverage.svh`.

| Covergroup | Sampled from | Bins |
| --- | --- | --- |
| `cg_command` | every completion | opcode against every status it can return (38 bins, unknown opcodes as one) |
| `cg_refusal` | completions with a status other than OK | EXISTS, NOT_FOUND, NO_SPACE, TABLE_FULL, BAD_OPCODE, BAD_TUPLE, TUPLE_BUSY, BAD_LENGTH for a wrong beat count and for a prefix past the family limit |
| `cg_prefix` | ROUTE_INSERT and ROUTE_DELETE completing OK | IPv4 /0, /5 to /7, /11 to /13 and so on to /32; IPv4 trie lengths (prefix length + 5) 6k - 1, 6k and 6k + 1; IPv6 /0, 6k - 1, 6k, 6k + 1 up to /61, /65 and /66; inserts and deletes apart |
| `cg_stash` | AXI4-Lite reads of STASH_USED | 0, 1 to 15, 16 to 47, 48 to 63, 64 |
| `cg_cuckoo` | HOST_INSERT and ACL_INSERT completing OK outside the stash, bits [54:49] | 0, 1, 2 to 7, 8 to 31, 32 moves, host and ACL apart |
| `cg_alloc` | `fhd_alloc_if` requests acknowledged by `fhd_alloc` | every size class taken (granted) and freed (free or defer), node pools (classes of 1 to 66 words) and the result pool (all 22 classes) apart |
| `cg_alloc_op` | the same requests | take, defer, check and a take from the reserve; a take and a free in each of the 12 pools |
| `cg_bank_wait` | `fhd_bank_if` update ports of every `fhd_bank`, outside the sweep | 0 to 5 cycles from request to grant |
| `cg_skip` | the canonical trie of the reference model's routes, after each command of the skip-row and exhaustive route tests | skip rows of 1 to 9 levels present; an insert that splits a skip row at its own level, at a middle level, at its last level, or with its prefix inside the chain; a delete that merges a chain with a skip row above, below, both or neither |

Verilator's `get_coverage()` returns 0 and it ignores `binsof`, so the bins are read from the merged database, and combinations are written as one coverpoint over a packed value instead of a cross.
