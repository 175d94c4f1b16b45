# core checkers and their bind files
