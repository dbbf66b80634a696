# Merge sorter: after every merge the held list is the top of the old list and the new beat,
# in order, and its empty places are zero
# Size: 3 candidate slots, 2 held entries (Slots and Kept of the sorter), candidate ET,
# position and isolation fields narrowed to 2 bits

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -F rtl/l1c.f rtl/check/l1c_merge_rank_checker.sv l1c_formal_reset.sv l1c_merge_sort_formal.sv --top l1c_merge_sort_formal -G Slots=3 -G Kept=2
prep -top l1c_merge_sort_formal

[files]
rtl
dv/formal/l1c_formal_reset.sv
dv/formal/l1c_merge_sort_formal.sv
