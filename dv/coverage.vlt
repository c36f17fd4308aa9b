`verilator_config
// Unit testbenches pack $urandom words and integer arguments into narrower fields on purpose
lint_off -rule WIDTHTRUNC -file "*dv/unit/*"
lint_off -rule WIDTHEXPAND -file "*dv/unit/*"
// The free map checker clears its slot owner table, 12,288 bits at full size, in one assignment
lint_off -rule WIDTHCONCAT -file "*rtl/check/atc_free_chk.sv"
// Only the testbench's own signals are driven and read from cocotb. Making every signal public,
// as cocotb's Verilator runner does, stops Verilator from optimizing the design and slows the runs.
public_flat_rw -module "atc_tb" -var "*"
