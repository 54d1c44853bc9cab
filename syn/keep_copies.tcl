# Register copies stay separate modules, so opt_merge cannot merge copies of the same signal
setattr -mod -set keep_hierarchy 1 hk_copy_reg*
setattr -mod -set keep_hierarchy 1 hk_copy_en*
