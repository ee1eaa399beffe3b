// Further top-level cases
