`verilator_config

// the shared includes declare every width and code for every module, and each takes only some;
// -match is needed because a file waiver alone covers only the first inclusion
lint_off -rule UNUSEDPARAM -file "*include/fl_params.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*include/fl_defs.vh" -match "*"

// the slice hash uses the page number only, and with one slice no address bit at all
lint_off -rule UNUSEDSIGNAL -file "*lib/fl_slice_hash.v" -match "*'addr'*"

// bound checkers sample the synchronized reset in their properties, which the lint counts as a
// synchronous use of an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*lib/fl_reset_sync.v" -match "*rst_sync_q*"

// the register-field include serves the register block and the apb decode, each of which reads a part
lint_off -rule UNUSEDPARAM -file "*include/fl_regs.vh" -match "*"

// bound checkers are simulation-only: they compare counters against 32-bit integer bounds, use
// blocking temporaries inside their clocked shadow models, keep two small modules in one file and
// take whole port lists through bind, of which each property reads a part
lint_off -rule WIDTHEXPAND -file "*chk/*.sv" -match "*"
lint_off -rule BLKSEQ -file "*chk/*.sv" -match "*"
lint_off -rule DECLFILENAME -file "*chk/*.sv" -match "*"
lint_off -rule UNUSEDSIGNAL -file "*chk/*.sv" -match "*"
lint_off -rule UNUSEDPARAM -file "*chk/*.sv" -match "*"
