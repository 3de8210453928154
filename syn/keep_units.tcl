# the modules right below the top keep their boundary, so that ABC maps each of
# them on its own, a single ABC run over the flat top did not end within an hour
setattr -mod -set keep_hierarchy 1 $::env(DESIGN_NAME)/t:* %M
