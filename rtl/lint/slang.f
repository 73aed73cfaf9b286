// slang waivers, one -Wno-<name> flag per line below the reason for it
