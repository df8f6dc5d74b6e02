from dataclasses import dataclass


@dataclass
class Word:
    valid: bool
    data: object = None


INVALID = Word(False)
