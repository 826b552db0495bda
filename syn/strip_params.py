#!/usr/bin/env python3
"""Drop the parameter lists of the black-box block instances in a Yosys netlist, in place."""

import re
import sys

path = sys.argv[1]
text = open(path).read()
text = re.sub(r"^(  wbl_[a-z0-9_]+) #\(\n(?:    \.[^\n]*\n)*  \) ", r"\1 ", text, flags=re.M)
open(path, "w").write(text)
