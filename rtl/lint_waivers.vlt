`verilator_config
// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, one reason each
// =============================================================================

// The shared package declares every constant of the design and each unit uses a few
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/opw_pkg.sv"

// The SEC-DED column table is shared by the encoder and decoder only
lint_off -rule UNUSEDPARAM -file "*rtl/lib/opw_secded_pkg.sv"

// Assertions sample rst_ni in their disable iff clause, which Verilator takes
// for a synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET

// Registers are written whole, so WSTRB and address bits [1:0] are ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/opw_csr.sv" -match "*s_axil_wstrb*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/opw_csr.sv" -match "*'addr'[1:0]*"

// Doorbells are counted at the opw_csr handshake, which sees every doorbell
// write, so the doorbell bit of the opw_cmdq event pulses is not used
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/opw_csr.sv" -match "*'perf_i'[0]*"

// The partitioner writes through the burst client, so the partition stream
// is never ready-checked. Write-only scratchpad ports return no data, and
// merge1 output tokens have no consumer because merge1 always writes to the
// stream.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/opw_top.sv" -match "*'merge1_token*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/opw_top.sv" -match "*'stream_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/opw_top.sv" -match "*'spm_rsp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/opw_top.sv" -match "*'spm_rsp_valid'*"

// A one-entry FIFO holds its entry in the output register and has no store
// behind it, so the store pointers and strobes are left unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/opw_fifo.sv" -match "*'write_ptr_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/opw_fifo.sv" -match "*'store_push'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/opw_fifo.sv" -match "*'store_pop'*"
