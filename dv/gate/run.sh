#!/usr/bin/env bash
# Gate-level run in Icarus
#
# Usage: run.sh NETLIST [RAM_PORTS]
# RAM_PORTS is the black-box port list that synthesis wrote beside the
# netlist. GATE_MODELS can name further simulation models, for example of
# RAM macros.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
netlist=${1:-}
ram_ports=${2:-}
build=${BUILD_DIR:-$root/build/gate}
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell

# Check the tools, the netlist and the cell models
for tool in iverilog vvp; do
  command -v $tool >/dev/null || { echo "FAIL: $tool not found"; exit 1; }
done
[ -n "$netlist" ] && [ -r "$netlist" ] || { echo "FAIL: no netlist at '${netlist}'"; exit 1; }
cell_models=("$cells"/*RVT*.v "$cells/empty.v")
for model in "${cell_models[@]}"; do
  [ -r "$model" ] || { echo "FAIL: cell model $model not found (is FLOW_HOME set?)"; exit 1; }
done
models=()
for model in ${GATE_MODELS:-}; do
  [ -r "$model" ] || { echo "FAIL: model $model not found"; exit 1; }
  models+=("$model")
done

# Give every RAM black box the behavioural model
mkdir -p "$build"
if [ -n "$ram_ports" ]; then
  [ -r "$ram_ports" ] || { echo "FAIL: no RAM port list at $ram_ports"; exit 1; }
  echo "RAM models from $ram_ports: $(grep -c '^module' "$ram_ports") black boxes"
  sed -e '/^(\* blackbox/d' -e 's/^endmodule/  sqm_gate_ram #(\
      .ADDR_W($bits(i_rd_addr)),\
      .WIDTH($bits(o_rd_data))\
  ) u_model (\
      .i_clk(i_clk),\
      .i_rd_en(i_rd_en),\
      .i_rd_addr(i_rd_addr),\
      .o_rd_data(o_rd_data),\
      .i_wr_en(i_wr_en),\
      .i_wr_addr(i_wr_addr),\
      .i_wr_data(i_wr_data)\
  );\
endmodule/' "$ram_ports" >"$build/ram_models.v"
  models+=("$root/dv/gate/sqm_gate_ram.sv" "$build/ram_models.v")
fi

# Compile
echo "compiling $netlist with $(wc -l <"$netlist") lines"
if ! iverilog -g2012 -o "$build/tb_gate.vvp" -s tb_gate "$root/dv/gate/tb_gate.sv" \
  "${models[@]}" "$netlist" "${cell_models[@]}" >"$build/compile.log" 2>&1; then
  grep -v 'sorry: ifnone with an edge-sensitive path' "$build/compile.log" | head -n 20
  echo "FAIL: compile, see $build/compile.log"
  exit 1
fi

# Run
echo "running, log in $build/sim.log"
start=$SECONDS
vvp -n "$build/tb_gate.vvp" 2>&1 | tee "$build/sim.log"
status=${PIPESTATUS[0]}
echo "simulation took $((SECONDS - start)) s"
if [ "$status" -ne 0 ] || ! grep -q '^PASS gate' "$build/sim.log"; then
  echo "FAIL: gate-level run"
  exit 1
fi
