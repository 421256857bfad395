// Package link bound checkers, read after the design sources by simulation and lint
rtl/kor_class_fifo_checker.sv
rtl/kor_class_arb_checker.sv
