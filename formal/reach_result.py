#!/usr/bin/env python3
"""Check that a reach run ended in its all-reached assertion."""
import json
import re
import sys

log_path, witness_map, expected = sys.argv[1], sys.argv[2], sys.argv[3]

with open(log_path) as log:
    text = log.read()

# Take the assertion name from the summary, or from the witness map of the model
# when the bounded search reports only the output number
named = re.search(r"failed assertion \S*?\.?(\w+) at \S+ step (\d+)", text)
numbered = re.search(r"Output (\d+) of miter .* was asserted in frame (\d+)", text)
if named:
    name, step = named.group(1), int(named.group(2))
elif numbered:
    output, step = int(numbered.group(1)), int(numbered.group(2))
    with open(witness_map) as handle:
        asserts = json.load(handle)["asserts"]
    name = asserts[output][-1].lstrip("\\") if output < len(asserts) else f"output {output}"
else:
    print(f"formal: no trace found, see {log_path}")
    sys.exit(1)

if name != expected:
    print(f"formal: the search ended in {name} at step {step}, not in {expected}")
    sys.exit(1)
print(f"formal: one trace reaches every corner case, in {step} steps")
