`verilator_config

// the package serves every unit, and one build uses only part of it
lint_off -rule UNUSEDPARAM -file "*/sk_pkg.sv"

// the action field queue keeps its name from the result format, and Verilator
// renames it only inside its own C++
lint_off -rule SYMRSVDWORD -file "*/sk_pkg.sv" -match "*'queue'*"
