# Logic BIST probe runs
