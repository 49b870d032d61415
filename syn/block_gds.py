# Layout of a hard block under a box name
# Run as: klayout -zz -r syn/block_gds.py -rd in_gds=BLOCK.gds -rd out_gds=BOX.gds -rd box=BOX

import re
import sys

import pya

# Library cells are emptied here and filled from the platform's GDS when the
# whole block is merged, so that they are not read twice. Every other cell of
# the block is renamed after the box, so that the via cells of the block and of
# the layout around it cannot meet under one name.
library_cell = re.compile(r"_ASAP7_75t_[A-Z]+$|^fake")

layout = pya.Layout()
layout.read(in_gds)  # noqa: F821
tops = layout.top_cells()
if len(tops) != 1:
    print(f"block_gds: FAILED, {in_gds} has {len(tops)} top cells")  # noqa: F821
    sys.exit(1)
top = tops[0]
block = top.name

# Empty the library cells and rename the others
emptied = 0
renamed = 0
for cell in layout.each_cell():
    if cell.cell_index() == top.cell_index():
        continue
    if library_cell.search(cell.name):
        cell.clear()
        emptied += 1
    else:
        cell.name = f"{box}_{cell.name}"  # noqa: F821
        renamed += 1
top.name = box  # noqa: F821

layout.write(out_gds)  # noqa: F821
print(f"block_gds: {box} from {block}, {emptied} library cells emptied, {renamed} cells renamed")  # noqa: F821
