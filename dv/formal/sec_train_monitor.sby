[tasks]
leak0
leak1
leak2
leak3
leak4
leak5
leak6
leak7
leak8
leak9
leak10
leak11
leak12
leak13
leak14
leak15

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
leak0: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=0 -G LEAK_HIGH=0 sec_train_monitor.v sec_train_monitor_formal.sv
leak1: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=1 -G LEAK_HIGH=1 sec_train_monitor.v sec_train_monitor_formal.sv
leak2: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=2 -G LEAK_HIGH=2 sec_train_monitor.v sec_train_monitor_formal.sv
leak3: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=3 -G LEAK_HIGH=3 sec_train_monitor.v sec_train_monitor_formal.sv
leak4: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=4 -G LEAK_HIGH=4 sec_train_monitor.v sec_train_monitor_formal.sv
leak5: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=5 -G LEAK_HIGH=5 sec_train_monitor.v sec_train_monitor_formal.sv
leak6: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=6 -G LEAK_HIGH=6 sec_train_monitor.v sec_train_monitor_formal.sv
leak7: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=7 -G LEAK_HIGH=7 sec_train_monitor.v sec_train_monitor_formal.sv
leak8: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=8 -G LEAK_HIGH=8 sec_train_monitor.v sec_train_monitor_formal.sv
leak9: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=9 -G LEAK_HIGH=9 sec_train_monitor.v sec_train_monitor_formal.sv
leak10: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=10 -G LEAK_HIGH=10 sec_train_monitor.v sec_train_monitor_formal.sv
leak11: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=11 -G LEAK_HIGH=11 sec_train_monitor.v sec_train_monitor_formal.sv
leak12: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=12 -G LEAK_HIGH=12 sec_train_monitor.v sec_train_monitor_formal.sv
leak13: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=13 -G LEAK_HIGH=13 sec_train_monitor.v sec_train_monitor_formal.sv
leak14: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=14 -G LEAK_HIGH=14 sec_train_monitor.v sec_train_monitor_formal.sv
leak15: read_slang -I . --top sec_train_monitor_formal -G LEAK_LOW=15 -G LEAK_HIGH=15 sec_train_monitor.v sec_train_monitor_formal.sv
prep -top sec_train_monitor_formal

[files]
../../rtl/sec_defs.vh
../../rtl/sec_train_monitor.v
sec_train_monitor_formal.sv
