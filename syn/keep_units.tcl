# every unit under dkt_top stays its own module, so area and paths can be read per unit
setattr -mod -set keep_hierarchy 1 dkt_top/t:dkt_* %M
