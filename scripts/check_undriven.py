#!/usr/bin/env python3
# Undriven net check

import json
import sys

# The slang frontend ties a never-assigned variable to x, which Yosys check
# accepts as driven, so named nets that carry x bits are reported here.
with open(sys.argv[1], encoding="utf-8") as handle:
    design = json.load(handle)

found = 0
for module_name, module in design["modules"].items():
    if module.get("attributes", {}).get("blackbox"):
        continue
    for net_name, net in module["netnames"].items():
        if net_name.startswith("$") or "x" not in net["bits"]:
            continue
        undriven = [str(index) for index, bit in enumerate(net["bits"]) if bit == "x"]
        source = net.get("attributes", {}).get("src", "no source")
        print(f"FAIL: {module_name}.{net_name} bits {','.join(undriven)} tied to x ({source})")
        found += 1

if found:
    print(f"FAIL: {found} nets tied to x")
    sys.exit(1)
print("PASS: no net tied to x")
