#!/bin/sh
# Equivalence of a netlist with the RTL
#
# tools/equiv.sh TOP FILE_LIST "PARAMETERS" NETLIST STAGES "LIBERTY FILES" FOLDER THREADS
# Exits with eqcheck's own status, so only 0 is a proof.
set -e
top=$1
list=$2
parameters=$3
netlist=$4
stages=$5
libraries=$6
folder=$7
threads=${8:-1}

# Place the inputs one folder below the working folder
rm -rf "$folder"
mkdir -p "$folder/in"
folder=$(realpath "$folder")
cp "$netlist" "$folder/in/net.v"
if [ -d "$stages" ]; then
  cp -r "$stages" "$folder/in/stages"
fi

# Write the reference, with the macros as boxes
echo "equiv: reference of $top"
library_options=""
for library in $libraries; do
  library_options="$library_options --lib $library"
done
parameter_options=""
for parameter in $parameters; do
  parameter_options="$parameter_options -G $parameter"
done
gatesyn ref --top "$top" --threads "$threads" $library_options $parameter_options \
  --findings "$folder/in/findings.txt" -o "$folder/in/ref.v" -f "$list"

# Write the job
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  separator=""
  for library in $libraries; do
    printf "%s'%s'" "$separator" "$library"
    separator=", "
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  if [ -d "$folder/in/stages" ]; then
    echo "hints: ['in/stages']"
  fi
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "budget_wall_s: 3600"
  echo "threads: $threads"
} > "$folder/job.yaml"

# Prove
echo "equiv: proving $netlist"
cd "$folder"
status=0
eqcheck --config job.yaml || status=$?
echo "equiv: eqcheck exit $status"
exit $status
