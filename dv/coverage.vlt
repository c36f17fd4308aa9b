`verilator_config
// Unit testbenches pack $urandom words and integer arguments into narrower fields on purpose
lint_off -rule WIDTHTRUNC -file "*dv/unit/*"
lint_off -rule WIDTHEXPAND -file "*dv/unit/*"
