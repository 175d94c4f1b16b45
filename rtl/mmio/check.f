# mmio checkers and their bind files
