`verilator_config

// The helper and BFM tasks that the tests call from many places are built
// out of line, which keeps each test process small. Only tasks without a
// wait are marked: an out-of-line task that waits makes Verilator switch
// $urandom to the calling process's own generator, and the stimulus of
// every seed would change. The marked tasks are called only from test
// processes, so the scheduler sees their writes.
lint_off -rule IMPURE -file "dv/tb/*"
lint_off -rule IMPURE -file "dv/tests/*"
