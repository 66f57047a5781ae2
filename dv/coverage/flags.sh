coverage_build=()
coverage_file() { :; }

# Coverage stays off unless ZAM_COVERAGE_DIR names the folder for the data files
if [ -n "${ZAM_COVERAGE_DIR:-}" ]; then
  mkdir -p "$ZAM_COVERAGE_DIR"
  coverage_build=(--coverage-line --coverage-user
    "$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)/rtl_only.vlt")
  coverage_file() { echo "+verilator+coverage+file+$ZAM_COVERAGE_DIR/$1.dat"; }
fi
