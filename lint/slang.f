--allow-hierarchical-const
